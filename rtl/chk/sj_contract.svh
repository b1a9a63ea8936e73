// Interface contract property, written once. A checker with Assume = 0
// asserts it, as in the proof of the unit that drives the interface and in
// every simulation. With Assume = 1 the same expression constrains the
// inputs of the unit that receives the interface in its own proof.
`ifndef SJ_CONTRACT_SVH
`define SJ_CONTRACT_SVH

`define SJ_CONTRACT(label, expr) \
  if (Assume) begin : g_``label \
    always_ff @(posedge clk) begin \
      if (rst_n) begin \
        label : assume (expr); \
      end \
    end \
  end else begin : g_``label \
    always_ff @(posedge clk) begin \
      if (rst_n) begin \
        label : assert (expr); \
      end \
    end \
  end

`endif
