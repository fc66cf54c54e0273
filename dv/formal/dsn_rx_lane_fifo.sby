[tasks]
small
small_cover

[options]
small: mode bmc
small: depth 16
small_cover: mode cover
small_cover: depth 16

[engines]
small: abc bmc3
small_cover: smtbmc yices

[script]
read_slang -D FORMAL --top dsn_rx_lane_fifo_props dsn_fec_pkg.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv dsn_ram_sp.sv dsn_rx_lane_fifo.sv dsn_rx_lane_fifo_props.sv
prep -top dsn_rx_lane_fifo_props

[files]
rtl/dsn_fec_pkg.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x256.sv
rtl/dsn_ram_sp.sv
rtl/dsn_rx_lane_fifo.sv
dv/formal/dsn_rx_lane_fifo_props.sv
