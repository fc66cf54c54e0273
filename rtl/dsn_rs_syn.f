rtl/dsn_rs_tables_pkg.sv
rtl/dsn_rs_pkg.sv
rtl/dsn_rs_syndrome.sv
rtl/dsn_rs_bm.sv
rtl/dsn_rs_chien.sv
rtl/dsn_rs_correct.sv
rtl/dsn_rs_decoder.sv
rtl/dsn_rs_encoder.sv
rtl/dsn_tx_rs_stage.sv
rtl/dsn_rx_rs_stage.sv
rtl/dsn_err_inserter.sv
