// oxbow_ijtag_xfer_hold_chk: the word that an oxbow_xfer destination loads
// has been stable for at least two destination cycles before the load edge
// (specification, section 9.4). A reset of the source that clears the held
// word while its toggle is still on the way shows here, since zero-delay RTL
// cannot tear the load.
module oxbow_ijtag_xfer_hold_chk #(
    parameter int unsigned WIDTH = 1
) (
    input logic             dst_clk_i,
    input logic             dst_rst_ni,
    input logic             load_i,      // the destination loads at this edge
    input logic [WIDTH-1:0] hold_i       // the source's held word
);

  realtime hold_t;  // last change of the held word
  realtime edge_t[2];  // the last two destination edges, [0] newest
  int seen_edges;
  int checked_loads;
  int hold_changes;

  initial begin
    hold_t = 0;
    seen_edges = 0;
    checked_loads = 0;
    hold_changes = 0;
  end

  // Not a lone "hold_t = $realtime": Verilator 5.052 makes an event control
  // whose body reads no signal into combinational logic that never runs
  // again, so hold_t stayed 0 and no load was ever flagged. The count keeps
  // it a process of its own.
  always @(hold_i) begin
    hold_t = $realtime;
    hold_changes++;
  end

  always @(posedge dst_clk_i) begin
    if (dst_rst_ni === 1'b1 && load_i === 1'b1 && seen_edges >= 2) begin
      checked_loads++;
      if (hold_t > edge_t[1])
        $error(
            "%m: load at %0t of a word that changed at %0t, after the edge at %0t two before",
            $realtime,
            hold_t,
            edge_t[1]
        );
    end
    edge_t[1] = edge_t[0];
    edge_t[0] = $realtime;
    if (seen_edges < 2) seen_edges++;
  end

endmodule
