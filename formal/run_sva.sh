#!/usr/bin/env bash
# run_sva.sh SIM OUT TESTDIR:TEST... : run unit and top tests with the
# checkers of formal/ bound in, and fail unless every one passes
set -u
sim=$1
out=$2
shift 2
mkdir -p "$out"

checkers="formal/hu_fifo_chk.sv formal/hu_fifo_bind.sv
formal/hu_lane_tx_credit_chk.sv formal/hu_lane_tx_credit_bind.sv
formal/hu_xbar_ingress_rr_chk.sv formal/hu_xbar_ingress_rr_bind.sv
formal/hu_path_tab_ref_chk.sv formal/hu_path_tab_ref_bind.sv
formal/hu_buf_free_chk.sv formal/hu_buf_free_bind.sv
formal/hu_ctl_notif_chk.sv formal/hu_ctl_notif_bind.sv
formal/hu_pcie_rx_chk.sv formal/hu_pcie_rx_bind.sv"

status=0
for job in "$@"; do
  IFS=: read -r folder name <<<"$job"
  list="$out/$(basename "$folder").f"
  cat "$folder/files.f" >"$list"
  # bind only what the test compiles
  for unit in hu_fifo hu_lane_tx_credit hu_xbar_ingress hu_path_tab hu_buf_free hu_ctl_notif hu_pcie_rx; do
    if grep -q "/$unit.sv" "$folder/files.f"; then
      grep "formal/${unit}_\(rr_\|ref_\)\?chk.sv" <<<"$checkers" | tr ' ' '\n' >>"$list"
    fi
  done
  read -r _ top seed plusargs < <(grep "^$name " "$folder/tests.txt")
  if [ -z "${top:-}" ]; then
    echo "formal: no test $name in $folder" >&2
    status=1
    continue
  fi
  log="$out/$(basename "$folder")_$name.log"
  # shellcheck disable=SC2086
  timeout "${SVA_TIMEOUT:-1200}" "$sim" "$list" "$top" "$seed" $plusargs >"$log" 2>&1
  code=$?
  if [ $code -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "formal: $folder $name with checkers PASS"
  else
    echo "formal: $folder $name with checkers FAIL (rc $code), see $log"
    status=1
  fi
done
exit $status
