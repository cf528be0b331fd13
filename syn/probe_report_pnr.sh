#!/usr/bin/env bash
# Break copies of a finished layout's reports and check that report_pnr.py fails on each
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${YD_TOP:-yd_epoch_eval}
run=${YD_PNR_WORK:-$root/build/pnr/$top}
reports=$run/reports/asap7/$top/base
logs=$run/logs/asap7/$top/base
work=$root/build/probe_report_pnr/$top
failed=0

# Check that the reports pass as they are
echo "probe_report_pnr: baseline on $run"
python3 "$root/syn/report_pnr.py" "$reports" "$logs" >/dev/null ||
  { echo "probe_report_pnr: the unchanged reports do not pass"; exit 1; }

# Apply one change to copies of the reports and expect a failure
probe() {
  local name=$1 file=$2 command=$3
  rm -rf "$work/$name"
  mkdir -p "$work/$name"
  cp -r "$reports" "$work/$name/reports"
  cp -r "$logs" "$work/$name/logs"
  (cd "$work/$name" && eval "$command")
  if python3 "$root/syn/report_pnr.py" "$work/$name/reports" "$work/$name/logs" \
    >"$work/$name/out.log" 2>&1; then
    echo "probe_report_pnr: $name NOT caught"
    failed=1
  else
    echo "probe_report_pnr: $name caught: $(grep -m1 FAIL "$work/$name/out.log")"
  fi
}

probe missing_signoff reports "rm reports/6_yd_signoff.rpt"
probe missing_drc reports "rm reports/5_route_drc.rpt"
probe missing_route_log logs "rm logs/5_2_route.log"
probe missing_metrics logs "rm logs/6_report.json"
probe cut_short reports "sed -i '/^end$/d' reports/6_yd_signoff.rpt"
probe missing_corner reports "sed -i '/^slack BC /d' reports/6_yd_signoff.rpt"
probe missing_gate_corner reports "sed -i '/^clock_gate_hold WC /d' reports/6_yd_signoff.rpt"
probe missing_figure reports "sed -i '/^nets_routed /d' reports/6_yd_signoff.rpt"
probe unparsed_line reports "sed -i 's/^macros .*/macros many/' reports/6_yd_signoff.rpt"
probe unknown_line reports "sed -i '1i total_power 1.0' reports/6_yd_signoff.rpt"
probe unrouted_net reports "sed -i 's/^nets_unrouted .*/nets_unrouted 1/' reports/6_yd_signoff.rpt"
probe router_violation logs "sed -i 's/Number of violations = 0\\./Number of violations = 3./' logs/5_2_route.log"
probe drc_listing reports "printf '  violation type: Short\\n' >>reports/5_route_drc.rpt"
probe negative_setup reports "sed -i 's/^slack WC setup worst [0-9.]*/slack WC setup worst -1.00/' reports/6_yd_signoff.rpt"
probe negative_total reports "sed -i 's/^slack BC hold worst \\([0-9.]*\\) total .*/slack BC hold worst \\1 total -0.50/' reports/6_yd_signoff.rpt"
probe untimed_gate reports "sed -i 's/^clock_gates .*/clock_gates 5/' reports/6_yd_signoff.rpt"
probe die_mismatch reports "sed -i 's/^die_area_um2 .*/die_area_um2 1.0/' reports/6_yd_signoff.rpt"
probe missing_tree_corner reports "sed -i '/^clock_tree BC /d' reports/6_yd_signoff.rpt"
probe missing_io_latency reports "sed -i '/^io_latency late /d' reports/6_yd_signoff.rpt"
probe unset_io_latency reports "sed -i 's/^io_latency early .*/io_latency early none/' reports/6_yd_signoff.rpt"
probe unparsed_tree reports "sed -i 's/^clock_tree WC min [^ ]*/clock_tree WC min fast/' reports/6_yd_signoff.rpt"
probe early_above_tree reports "sed -i 's/^io_latency early .*/io_latency early 10000.00/' reports/6_yd_signoff.rpt"
probe late_below_tree reports "sed -i 's/^io_latency late .*/io_latency late -1.00/' reports/6_yd_signoff.rpt"
probe tree_skew_mismatch reports "sed -i 's/^\\(clock_tree BC .* skew \\)[^ ]*/\\1-5.00/' reports/6_yd_signoff.rpt"

[[ $failed -eq 0 ]] || { echo "probe_report_pnr: FAIL"; exit 1; }
echo "probe_report_pnr: every broken report was caught"
