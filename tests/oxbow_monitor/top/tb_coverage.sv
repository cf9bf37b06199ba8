// tb_coverage: the test plan's cover points as covergroups, read from
// the coverage data file (verilator_coverage). Bench events that only the
// components' counters see are sampled once per counter increase.
module tb_coverage
  import oxbow_tb_pkg::*;
#(
    parameter tb_cfg_t CFG = CFG_DEFAULT
) (
    oxbow_tb_if dif
);
  `include "oxbow_tb_cfg.svh"

  int cov_kind;
  int cov_status;
  bit cov_found;
  int cov_setting;
  int cov_sign;
  int cov_flagged;
  int cov_filter;
  int cov_sync_kind;
  // Counters of bench events owned here
  int fifo_full_edges;
  int reset_in_search;
  int reset_in_report;

  covergroup cg_rec;
    cp_kind: coverpoint cov_kind {bins offset = {0}; bins delay = {1};}
    cp_status: coverpoint cov_status {bins code[] = {[0 : 4]};}
    x_kind_status: cross cp_kind, cp_status;
    cp_found_setting: coverpoint cov_setting iff (cov_found) {
      bins setting[] = {[0 : SM_SETTINGS - 1]};
    }
    cp_found_sign: coverpoint cov_sign iff (cov_found) {bins sign[] = {0, 1};}
    x_found: cross cp_found_setting, cp_found_sign;
    cp_flagged: coverpoint cov_flagged {bins flagged = {1};}
  endgroup

  covergroup cg_filter;
    cp_filter: coverpoint cov_filter {bins filt[] = {[0 : 3]};}
  endgroup

  covergroup cg_sync;
    cp_sync: coverpoint cov_sync_kind {
      bins early = {0};
      bins accepted = {1};
      bins missing = {2};
      bins at_deadline = {3};
      bins in_tail = {4};
      bins early_last = {5};
    }
  endgroup

  cg_rec cg_rec_inst = new;
  cg_filter cg_filter_inst = new;
  cg_sync cg_sync_inst = new;

  typedef enum int {
    EV_FIFO_FULL,
    EV_RESET_IN_SEARCH,
    EV_RESET_IN_REPORT,
    EV_HOLD_DEFERRED,
    EV_TRANSFER_EDGE_WRITE,
    EV_SPARE_RISE,
    EV_SPARE_CLEAR,
    EV_SYNC_WHILE_STOPPED
  } bench_event_e;

  bench_event_e cov_event;

  covergroup cg_bench;
    cp_event: coverpoint cov_event {
      bins fifo_full = {EV_FIFO_FULL};
      bins reset_in_search = {EV_RESET_IN_SEARCH};
      bins reset_in_report = {EV_RESET_IN_REPORT};
      bins hold_deferred = {EV_HOLD_DEFERRED};
      bins transfer_edge_write = {EV_TRANSFER_EDGE_WRITE};
      bins spare_rise = {EV_SPARE_RISE};
      bins spare_clear = {EV_SPARE_CLEAR};
      bins sync_while_stopped = {EV_SYNC_WHILE_STOPPED};
    }
  endgroup

  cg_bench cg_bench_inst = new;

  function automatic void sample_record(record_t rec);
    cov_kind = int'(rec.kind);
    cov_status = int'(rec.status);
    cov_found = (rec.kind == KIND_OFFSET) && (rec.status inside {OFS_OK, OFS_BELOW_FLOOR}) &&
        (rec.beta != 0);
    cov_setting = int'(rec.setting);
    cov_sign = int'(rec.sign);
    cov_flagged = int'(rec.drop);
    cg_rec_inst.sample();
  endfunction

  function automatic void sample_filter(int filter);
    cov_filter = filter;
    cg_filter_inst.sample();
  endfunction

  // 0 early, 1 accepted, 2 missing (free-running), 3 accepted at the deadline
  function automatic void sample_sync(int kind);
    cov_sync_kind = kind;
    cg_sync_inst.sample();
  endfunction

  function automatic void count_fifo_full();
    if (oxm_ref_fifo_count() >= int'(FIFO_DEPTH)) fifo_full_edges++;
  endfunction

  int seen_fifo_full;
  int seen_reset_search;
  int seen_reset_report;
  int seen_deferred;
  int seen_edge_writes;
  int seen_spare_rise;
  int seen_spare_clear;
  int seen_stopped_syncs;

  function automatic void bench_event(bit happened, bench_event_e event_id);
    if (!happened) return;
    cov_event = event_id;
    cg_bench_inst.sample();
  endfunction

  // The negative edge at time 0 (a random initial clock level) comes before
  // the reset; its counts are only the starting point
  function automatic void sample_bench_events();
    if (cycle > 0) begin
      bench_event(fifo_full_edges != seen_fifo_full, EV_FIFO_FULL);
      bench_event(reset_in_search != seen_reset_search, EV_RESET_IN_SEARCH);
      bench_event(reset_in_report != seen_reset_report, EV_RESET_IN_REPORT);
      bench_event(u_trk.transfers_deferred != seen_deferred, EV_HOLD_DEFERRED);
      bench_event(u_trk.transfer_edge_writes != seen_edge_writes, EV_TRANSFER_EDGE_WRITE);
      bench_event(u_sb.spare_rises != seen_spare_rise, EV_SPARE_RISE);
      bench_event(u_sb.spare_clears != seen_spare_clear, EV_SPARE_CLEAR);
      bench_event(u_trk.stopped_syncs != seen_stopped_syncs, EV_SYNC_WHILE_STOPPED);
    end
    seen_fifo_full = fifo_full_edges;
    seen_reset_search = reset_in_search;
    seen_reset_report = reset_in_report;
    seen_deferred = u_trk.transfers_deferred;
    seen_edge_writes = u_trk.transfer_edge_writes;
    seen_spare_rise = u_sb.spare_rises;
    seen_spare_clear = u_sb.spare_clears;
    seen_stopped_syncs = u_trk.stopped_syncs;
  endfunction

endmodule
