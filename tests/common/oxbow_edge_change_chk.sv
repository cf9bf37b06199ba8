// oxbow_edge_change_chk: a word that flops of one clk_i reset domain sample
// changes only in a time step with a rising clk_i edge, or while that domain
// is in reset. An asynchronous clear of the word's source by another reset
// shows here as a change between edges, which zero-delay RTL cannot tear.
module oxbow_edge_change_chk #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,
    input logic             rst_ni,  // reset of the flops that sample sig_i
    input logic [WIDTH-1:0] sig_i
);

  // Flops update in the NBA region after the edge's active region, so the
  // edge time is recorded before any change it causes is seen below.
  realtime last_rise_t;
  bit      seen_rise;
  int      checked_changes;
  int      bad_changes;

  initial begin
    seen_rise = 1'b0;
    checked_changes = 0;
    bad_changes = 0;
  end

  always @(posedge clk_i) begin
    last_rise_t = $realtime;
    seen_rise   = 1'b1;
  end

  always @(sig_i) begin
    if (seen_rise && (rst_ni === 1'b1)) begin
      checked_changes++;
      if ($realtime != last_rise_t) begin
        bad_changes++;
        $error("%m: word changed at %0t between clk_i edges (last edge %0t) outside reset",
               $realtime, last_rise_t);
      end
    end
  end

endmodule
