# Proofs at reduced sizes, and the same properties as bound checkers in the
# simulator. SIM_RUN comes from the flow include.
FORMAL_OUT := build/formal/make

# Proof jobs run side by side, FORMAL_JOBS at once (one per core unless set).
# Wall budget of each proof job, in seconds. The bounded PCIe receive proof
# took 14 minutes on a loaded machine.
export FORMAL_TIMEOUT ?= 1800

FORMAL_PROOFS := \
  hu_fifo:depth3 \
  hu_fifo:depth4 \
  hu_xbar_ingress:grant \
  hu_xbar_ingress:progress \
  hu_path_tab:prove \
  hu_buf_free:cells4 \
  hu_lane_tx_credit:lemmas \
  hu_lane_tx_credit:shared \
  hu_lane_tx_credit:balance \
  hu_ctl_notif:prove

FORMAL_SVA_TESTS := \
  dv/unit/xbar:random_1 \
  dv/unit/xbar:contention \
  dv/unit/path_tab:random_1 \
  dv/unit/path_tab:unplug \
  dv/unit/buf:lane_path_removal \
  dv/unit/buf:proto_clear_reset \
  dv/unit/lane_tx:lane_tx_all \
  dv/unit/lane_tx:lane_tx_sync_order \
  dv/unit/lane_tx:lane_tx_stale_refund \
  dv/top:ese_shared \
  dv/unit/ctl:notif_host \
  dv/unit/ctl:notif_device \
  dv/unit/ctl:mix_host \
  dv/unit/ctl:mix_device

.PHONY: formal formal-proofs formal-sva

formal: formal-proofs formal-sva

formal-proofs:
	formal/run_proofs.sh $(FORMAL_OUT)/proofs $(FORMAL_PROOFS)

formal-sva:
	formal/run_sva.sh $(SIM_RUN) $(FORMAL_OUT)/sva $(FORMAL_SVA_TESTS)

# Buffer queue order, and a removal test with the queue checker bound
FORMAL_PROOFS += hu_buf_queue:cells2
FORMAL_SVA_TESTS += dv/unit/buf:proto_removal_in_flight

# PCIe receive: whole packets are one tag's segments in order. Every job is
# bounded, and the join jobs take the unit from the head merge on.
FORMAL_PROOFS += \
  hu_pcie_rx:data \
  hu_pcie_rx:reach \
  hu_pcie_rx:join_ctl \
  hu_pcie_rx:join_data \
  hu_pcie_rx:join_reach
FORMAL_SVA_TESTS += \
  dv/unit/pcie:pcie_errors_rx \
  dv/unit/pcie:pcie_nullify_rx \
  dv/unit/pcie:pcie_random_1 \
  dv/unit/pcie:pcie_errors_rx_up \
  dv/unit/pcie:pcie_link_down \
  dv/unit/pcie:pcie_lengths_rx
