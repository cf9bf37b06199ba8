// oxbow_ijtag_avmm_bridge: bridge TDR whose READ or WRITE Update-DR launches
// one Avalon-MM master transaction in clk_i; the response (read data, error,
// count) returns with the acknowledge. Timeout after BRIDGE_TIMEOUT cycles.
module oxbow_ijtag_avmm_bridge
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned CSR_AW = 6,
    parameter int unsigned BRIDGE_TIMEOUT = 64
) (
    // tck_i side
    input  logic              tck_i,
    input  logic              rst_ni,              // trst_ni and rst_ni, in tck_i
    input  logic              scan_reset_i,        // Test-Logic-Reset
    input  logic              sel_i,               // TDR in the active path
    input  logic              capture_en_i,
    input  logic              shift_en_i,
    input  logic              update_en_i,
    input  logic              si_i,
    output logic              so_o,
    // clk_i side
    input  logic              clk_i,
    input  logic              clk_rst_ni,          // trst_ni and rst_ni, in clk_i (crossing)
    input  logic              bus_rst_ni,          // rst_ni, in clk_i (bus master)
    // Avalon-MM master
    output logic [CSR_AW-1:0] avm_address_o,       // word address
    output logic              avm_read_o,
    output logic              avm_write_o,
    output logic [DATA_W-1:0] avm_writedata_o,
    output logic [  BE_W-1:0] avm_byteenable_o,
    input  logic              avm_waitrequest_i,
    input  logic [DATA_W-1:0] avm_readdata_i,
    input  logic              avm_readdatavalid_i
);

  `include "oxbow_assert.svh"

  // Port-list skeleton: the body is not written yet.
  logic unused_inputs;
  assign unused_inputs = ^{tck_i, rst_ni, scan_reset_i, sel_i, capture_en_i, shift_en_i,
                           update_en_i, si_i, clk_i, clk_rst_ni, bus_rst_ni, avm_waitrequest_i,
                           avm_readdata_i, avm_readdatavalid_i, BRIDGE_TIMEOUT};

  assign so_o = 1'b0;
  assign avm_address_o = '0;
  assign avm_read_o = 1'b0;
  assign avm_write_o = 1'b0;
  assign avm_writedata_o = '0;
  assign avm_byteenable_o = '0;

endmodule
