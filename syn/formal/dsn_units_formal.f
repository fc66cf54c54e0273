-f rtl/dsn_core_syn.f
rtl/dsn_formal_pkg.sv
syn/formal/dsn_syndrome_store_formal.sv
syn/formal/dsn_window_scheduler_formal.sv
