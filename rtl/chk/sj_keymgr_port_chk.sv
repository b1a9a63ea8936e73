// Key hiding check for sj_keymgr_port
module sj_keymgr_port_chk
  import sj_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            read_open,
    input logic [KeyW-1:0] rsp_key
);

  // verilog_format: off
  idle_port_key_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !read_open |=> rsp_key == '0);
  // verilog_format: on

endmodule

bind sj_keymgr_port sj_keymgr_port_chk u_keymgr_port_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .read_open(rd && selected.valid && !selected.closing),
    .rsp_key  (rsp.key)
);
