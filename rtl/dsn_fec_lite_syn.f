+define+DSN_LITE
-f rtl/dsn_core_syn.f
rtl/dsn_fec.sv
