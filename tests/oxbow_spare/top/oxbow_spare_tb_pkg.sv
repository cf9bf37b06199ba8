// oxbow_spare_tb_pkg: state shared by the top bench's components: the edge
// count, the model and rule checker, the error count, the sync sample edges
// the generator produced and the seeded random helpers.
package oxbow_spare_tb_pkg;
  import oxbow_spare_model_pkg::*;

  localparam int ERROR_PRINT_MAX = 30;

  longint edge_now = 0;  // rising edges of clk_i so far
  int n_errors = 0;
  spare_model model;
  m_rules rules;
  longint sync_samples[$];  // sample edge of every generated sync pulse
  bit quiet_errors = 0;

  function automatic void tb_error(string msg);
    n_errors++;
    if (n_errors <= ERROR_PRINT_MAX) $display("%%Error-TB edge %0d: %s", edge_now, msg);
  endfunction

  function automatic void tb_check(bit cond, string msg);
    if (!cond) tb_error(msg);
  endfunction

  function automatic int rnd_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit rnd_chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Latest generated sync sample edge at or before e, -1 when none
  function automatic longint sync_at_or_before(longint e);
    longint best = -1;
    for (int idx = sync_samples.size() - 1; idx >= 0; idx--) begin
      if (sync_samples[idx] <= e) begin
        best = sync_samples[idx];
        break;
      end
    end
    return best;
  endfunction

  // First generated sync sample edge at or after e, -1 when none
  function automatic longint sync_at_or_after(longint e);
    foreach (sync_samples[idx]) if (sync_samples[idx] >= e) return sync_samples[idx];
    return -1;
  endfunction

endpackage
