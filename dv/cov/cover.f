dv/cov/hu_cov_xbar.sv
dv/cov/hu_cov_lane_rx.sv
dv/cov/hu_cov_lane_tx.sv
dv/cov/hu_cov_ctl.sv
dv/cov/hu_cov_notif.sv
dv/cov/hu_cov_rtr.sv
dv/cov/hu_cov_buf.sv
dv/cov/hu_cov_core.sv
dv/cov/hu_cov_link.sv
dv/cov/hu_cov_usb3.sv
dv/cov/hu_cov_wake.sv
dv/cov/hu_cov_merge.sv
dv/cov/hu_cov_pcie.sv
dv/cov/hu_cov_bind.sv
