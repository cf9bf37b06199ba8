// oxbow_ijtag_tb_if: the pins the JTAG driver class drives and samples: the
// TAP pins of oxbow_ijtag, the client port of the second network, and the
// instrument levels the model sees at each TCK edge.
interface oxbow_ijtag_tb_if;
  logic        tck;
  logic        tms;
  logic        tdi;
  logic        tdo;
  logic        tdo_en;
  logic        n2_so;
  logic        n2_select;
  logic        n2_capture;
  logic        n2_shift;
  logic        n2_update;
  logic        n2_reset;
  logic        comp;
  logic [15:0] finish;
  logic [14:0] code       [16];
endinterface
