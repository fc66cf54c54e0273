[tasks]
small
small_cover

[options]
small: mode bmc
small: depth 14
small_cover: mode cover
small_cover: depth 20

[engines]
small: abc bmc3
small_cover: smtbmc yices

[script]
read_slang -D FORMAL --top dsn_rx_lane_reassembly_props dsn_fec_pkg.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv dsn_ram_sp.sv dsn_rx_lane_fifo.sv dsn_rx_lane_reassembly.sv dsn_rx_lane_reassembly_props.sv
prep -top dsn_rx_lane_reassembly_props

[files]
rtl/dsn_fec_pkg.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x256.sv
rtl/dsn_ram_sp.sv
rtl/dsn_rx_lane_fifo.sv
rtl/dsn_rx_lane_reassembly.sv
dv/formal/dsn_rx_lane_reassembly_props.sv
