// oxs_tb_sync_gen: the servo sync pulse, driven after the falling clock edge
// so its sample edge is defined; periodic, stopped, or single pulses. Every
// pulse's sample edge is logged in the bench package.
module oxs_tb_sync_gen (
    input  logic clk_i,
    output logic sync_o
);
  import oxbow_spare_tb_pkg::*;

  int period = 0;  // 0: stopped
  int width = 3;  // cycles high, >= 2
  int countdown = 0;
  int high_left = 0;
  bit manual_req = 0;
  int low_for = 0;  // falling edges sync_o has been low

  initial sync_o = 1'b0;

  // Start a periodic sync whose first pulse is sampled first_delay + 1 edges from now
  function automatic void start(int new_period, int first_delay = 0);
    if (new_period < width + 2)
      tb_error("sync generator: period shorter than the pulse and one low cycle");
    period = new_period;
    countdown = first_delay;
  endfunction

  function automatic void stop();
    period = 0;
  endfunction

  // One pulse now, whatever the period (an early sync when it falls inside one)
  function automatic void pulse();
    manual_req = 1;
  endfunction

  always @(negedge clk_i) begin
    bit start_pulse;
    start_pulse = 0;
    if (high_left > 0) begin
      high_left--;
      if (high_left == 0) sync_o = 1'b0;
    end
    if (period > 0) begin
      if (countdown == 0) begin
        start_pulse = 1;
        countdown   = period - 1;
      end else countdown--;
    end
    if (manual_req) begin
      start_pulse = 1;
      manual_req  = 0;
    end
    // a pulse due while high or just after is postponed: one low cycle first
    if (start_pulse && (sync_o || low_for < 1)) begin
      if (period > 0 && countdown == period - 1) countdown = 0;
      else manual_req = 1;
      start_pulse = 0;
    end
    if (!sync_o) low_for++;
    else low_for = 0;
    if (start_pulse) begin
      begin
        sync_o = 1'b1;
        high_left = width;
        sync_samples.push_back(edge_now + 1);
      end
    end
  end
endmodule
