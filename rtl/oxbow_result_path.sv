// oxbow_result_path: record assembly, drop flag, result FIFO and the
// Avalon-ST source. The schedule never waits for the sink.
module oxbow_result_path
  import oxbow_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input cfg_t cfg_i,
    input frame_state_t frame_i,
    input ofs_result_t ofs_result_i,
    input dly_result_t dly_result_i,
    output logic [REC_W-1:0] st_data_o,
    output logic st_valid_o,
    input logic st_ready_i,
    output logic [DROP_CNT_W-1:0] drop_cnt_o,
    input logic drop_cnt_clr_i,
    output logic drop_event_o,  // a record was dropped
    output logic error_event_o  // a record with an error status was built
);
endmodule
