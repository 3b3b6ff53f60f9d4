[tasks]
lemmas
shared
balance

[options]
lemmas: mode prove
shared: mode bmc
shared: depth 14
balance: mode bmc
balance: depth 20

[engines]
lemmas: abc pdr
shared: smtbmc bitwuzla
balance: smtbmc bitwuzla

[script]
lemmas: read_slang hu_pkg.sv hu_own_pkg.sv hu_lane_tx_credit.sv hu_lane_tx_credit_prop.sv --top hu_lane_tx_credit_prop -G Part=1
shared: read_slang hu_pkg.sv hu_own_pkg.sv hu_lane_tx_credit.sv hu_lane_tx_credit_prop.sv --top hu_lane_tx_credit_prop -G Part=2
balance: read_slang hu_pkg.sv hu_own_pkg.sv hu_lane_tx_credit.sv hu_lane_tx_credit_prop.sv --top hu_lane_tx_credit_prop -G Part=3
prep -top hu_lane_tx_credit_prop

[files]
build/formal/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/lane_tx/hu_lane_tx_credit.sv
formal/hu_lane_tx_credit_prop.sv
