[tasks]
order_16 bmc
order_20 bmc
order_cover cover

[options]
bmc: mode bmc
order_16: depth 16
order_20: depth 20
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_window_memory_props dsn_fec_pkg.sv dsn_gf_tables_pkg.sv dsn_sched_pkg.sv dsn_formal_pkg.sv dsn_window_departure.sv dsn_ram_sp.sv fakeram7_256x256.sv fakeram7_256x32.sv dsn_window_flip_in.sv dsn_window_rmw.sv dsn_window_memory.sv dsn_window_memory_props.sv
prep -top dsn_window_memory_props
flatten
cutpoint -noscopeinfo w:u_mem.due
opt_clean

[files]
rtl/dsn_fec_pkg.sv
rtl/dsn_gf_tables_pkg.sv
rtl/dsn_sched_pkg.sv
rtl/dsn_formal_pkg.sv
rtl/dsn_window_departure.sv
rtl/dsn_ram_sp.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/dsn_window_flip_in.sv
rtl/dsn_window_rmw.sv
rtl/dsn_window_memory.sv
dv/formal/dsn_window_memory_props.sv
