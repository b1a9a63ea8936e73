// Egress credits of both directions balance whenever a direction is empty
module sj_credit_chk
  import sj_pkg::*;
#(
    parameter  int Lanes        = 1,
    localparam int CreditCountW = $clog2(EgressDepth + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [1:0]                   seq_s1_valid,
    input logic [1:0]                   seq_s2_valid,
    input logic [1:0]                   seq_wait,
    input logic [1:0][CreditCountW-1:0] seq_credit,
    input logic [1:0][       Lanes-1:0] seq_line_in_valid,
    input logic [1:0][       Lanes-1:0] seq_out_valid,
    input logic [1:0]                   cts_read,
    input logic [1:0]                   cts_offer,
    input logic [1:0]                   cts_front,
    input logic [1:0]                   cts_front_send,
    input logic [1:0]                   cts_credit,
    input logic [1:0][            31:0] eg_ram_count,
    input logic [1:0][            31:0] eg_read_count,
    input logic [1:0][            31:0] eg_win_count,
    input logic [1:0][            31:0] eg_credit
);

  for (genvar dir = 0; dir < 2; dir++) begin : g_dir
    logic [15:0] in_lanes_q;
    logic empty;

    // Pieces between lane input and the stealing unit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_lanes_q <= '0;
      end else begin
        in_lanes_q <= in_lanes_q + 16'($countones(seq_line_in_valid[dir])) -
            16'($countones(seq_out_valid[dir]));
      end
    end

    assign empty = !seq_s1_valid[dir] && !seq_s2_valid[dir] && !seq_wait[dir]
        && (in_lanes_q == '0) && (seq_out_valid[dir] == '0)
        && !cts_read[dir] && !cts_offer[dir] && !cts_front[dir] && !cts_front_send[dir]
        && !cts_credit[dir]
        && (eg_ram_count[dir] == 0) && (eg_read_count[dir] == 0) && (eg_win_count[dir] == 0)
        && (eg_credit[dir] == 0);

    // Review case DR11: held blocks, tails and recombined blocks give back
    // every credit they take
    credits_home_when_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      empty |-> int'(seq_credit[dir]) == EgressDepth);
  end

endmodule

bind sj_top sj_credit_chk #(
    .Lanes(Lanes)
) u_credit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_s1_valid({g_dir[1].u_seq.s1_valid_q, g_dir[0].u_seq.s1_valid_q}),
    .seq_s2_valid({g_dir[1].u_seq.s2_valid_q, g_dir[0].u_seq.s2_valid_q}),
    .seq_wait({g_dir[1].u_seq.wait_q, g_dir[0].u_seq.wait_q}),
    .seq_credit({g_dir[1].u_seq.credit_q, g_dir[0].u_seq.credit_q}),
    .seq_line_in_valid({g_dir[1].u_seq.line_in_valid, g_dir[0].u_seq.line_in_valid}),
    .seq_out_valid({g_dir[1].u_seq.eg_valid_q, g_dir[0].u_seq.eg_valid_q}),
    .cts_read({g_dir[1].u_cts.read_q, g_dir[0].u_cts.read_q}),
    .cts_offer({g_dir[1].u_cts.offer_valid_q, g_dir[0].u_cts.offer_valid_q}),
    .cts_front({g_dir[1].u_cts.front_valid_q, g_dir[0].u_cts.front_valid_q}),
    .cts_front_send({g_dir[1].u_cts.front_send_q, g_dir[0].u_cts.front_send_q}),
    .cts_credit({g_dir[1].u_cts.credit_q, g_dir[0].u_cts.credit_q}),
    .eg_ram_count({
      32'(g_dir[1].u_egress.u_buf.ram_count_q), 32'(g_dir[0].u_egress.u_buf.ram_count_q)
    }),
    .eg_read_count({
      32'(g_dir[1].u_egress.u_buf.read_count_q), 32'(g_dir[0].u_egress.u_buf.read_count_q)
    }),
    .eg_win_count({
      32'(g_dir[1].u_egress.u_buf.win_count_q), 32'(g_dir[0].u_egress.u_buf.win_count_q)
    }),
    .eg_credit({32'(g_dir[1].u_egress.u_buf.credit_q), 32'(g_dir[0].u_egress.u_buf.credit_q)})
);
