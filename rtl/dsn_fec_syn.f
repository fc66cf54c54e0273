-f rtl/dsn_core_syn.f
-f rtl/dsn_rs_syn.f
rtl/dsn_fec.sv
