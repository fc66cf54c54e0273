[tasks]
small

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_window_rmw_props dsn_window_rmw.sv dsn_window_rmw_props.sv \
small: -G DEPTH=4 -G PUSHES=2 -G POPS=2 -G ROWS=2 -G WIDTH=8
prep -top dsn_window_rmw_props

[files]
rtl/dsn_window_rmw.sv
dv/formal/dsn_window_rmw_props.sv
