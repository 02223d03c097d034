`include "hdfe_defs.vh"

module hdfe_builder_ready_check #(
    parameter int NUM_ANT = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_ANT-1:0] flip_req,
    input logic               done,
    input logic               busy
);

  free_at_flip :
  assert property (@(posedge clk) disable iff (!rst_n) (flip_req != '0) |-> !busy)
  else $error("builder busy in the cycle of its flip request");

  // an accepted LUT port request is answered within 8 cycles, so busy falls 7 cycles after done
  free_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> ##[0:7] !busy)
  else $error("builder still busy 7 cycles after done");

endmodule

bind hdfe_lut_builder hdfe_builder_ready_check #(
    .NUM_ANT(NUM_ANT)
) u_builder_ready_check (
    .clk     (clk),
    .rst_n   (rst_n),
    .flip_req(flip_req),
    .done    (done),
    .busy    (busy)
);
