[tasks]
depth_8

[options]
mode bmc
depth 13

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_tx_client_fifo_props dsn_fec_pkg.sv fakeram7_256x256.sv fakeram7_256x32.sv dsn_ram_sp.sv dsn_tx_client_fifo.sv dsn_tx_client_fifo_props.sv \
depth_8: -G DEPTH=8 -G PREFETCH=4
prep -top dsn_tx_client_fifo_props

[files]
rtl/dsn_fec_pkg.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/dsn_ram_sp.sv
rtl/dsn_tx_client_fifo.sv
dv/formal/dsn_tx_client_fifo_props.sv
