[tasks]
latency_64 induction
latency_100 induction
latency_127 induction
latency_any induction
first_arrival induction

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_window_departure_props dsn_fec_pkg.sv dsn_ram_sp.sv fakeram7_256x256.sv fakeram7_256x32.sv dsn_window_departure.sv dsn_window_departure_props.sv \
latency_64: -G LATENCY_MIN=64 -G LATENCY_MAX=64 \
latency_100: -G LATENCY_MIN=100 -G LATENCY_MAX=100 \
latency_127: -G LATENCY_MIN=127 -G LATENCY_MAX=127 \
latency_any: -G LATENCY_MIN=64 -G LATENCY_MAX=127 \
induction: -G INVARIANTS=1 \
first_arrival: -G LATENCY_MIN=64 -G LATENCY_MAX=127 -G FIRST_ONLY=1 \
-G LATENCY_W=7
prep -top dsn_window_departure_props

[files]
rtl/dsn_fec_pkg.sv
rtl/dsn_ram_sp.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/dsn_window_departure.sv
dv/formal/dsn_window_departure_props.sv
