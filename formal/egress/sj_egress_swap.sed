# Control copy of sj_egress for one lane: the first two pieces after reset
# reach the buffer in swapped order, and every later piece keeps its order.
s/      \.in_count  (in_count),/      .in_count  (swap_count),/
s/      \.in_data   (in_pieces),/      .in_data   (swap_pieces),/
/^  \/\/ Egress buffer$/i\
  logic [CreditW-1:0] swap_count;\
  stored_piece_t [Lanes-1:0] swap_pieces;\
  stored_piece_t held_q;\
  logic held_valid_q;\
  logic swapped_q;\
\
  always_comb begin\
    swap_count = in_count;\
    swap_pieces = in_pieces;\
    if (!swapped_q || held_valid_q) begin\
      swap_count = '0;\
    end\
    if (!held_valid_q && swapped_q) begin\
      swap_count = in_count;\
    end else if (held_valid_q && !swapped_q && (in_count != '0)) begin\
      swap_count = in_count;\
    end else if (held_valid_q && swapped_q) begin\
      swap_count = CreditW'(1);\
      swap_pieces[0] = held_q;\
    end\
  end\
\
  always_ff @(posedge clk or negedge rst_n) begin\
    if (!rst_n) begin\
      held_valid_q <= 1'b0;\
      swapped_q <= 1'b0;\
    end else begin\
      if (!held_valid_q && !swapped_q && (in_count != '0)) begin\
        held_valid_q <= 1'b1;\
      end else if (held_valid_q && !swapped_q && (in_count != '0)) begin\
        swapped_q <= 1'b1;\
      end else if (held_valid_q && swapped_q) begin\
        held_valid_q <= in_count != '0;\
      end\
    end\
  end\
\
  always_ff @(posedge clk) begin\
    if (in_count != '0 && (!held_valid_q || swapped_q)) begin\
      held_q <= in_pieces[0];\
    end\
  end\

