`include "hdfe_defs.vh"

module hdfe_builder_ready_check #(
    parameter int NUM_ANT = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic [NUM_ANT-1:0] req_valid,
    input logic [NUM_ANT-1:0] req_ready,
    input logic [NUM_ANT-1:0] rsp_valid,
    input logic [NUM_ANT-1:0] flip_req,
    input logic               done,
    input logic               stale,
    input logic               busy
);

  logic asked_reg;
  logic ended_reg;

  // port request taken and not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) asked_reg <= 1'b0;
    else if ((req_valid & req_ready) != '0) asked_reg <= 1'b1;
    else if (rsp_valid != '0) asked_reg <= 1'b0;
  end

  // from done up to the next start
  always_ff @(posedge clk) begin
    if (!rst_n || start) ended_reg <= 1'b0;
    else if (done) ended_reg <= 1'b1;
  end

  // A port answer later than 8 cycles after the request is taken lies outside
  // the port timing that the release bound rests on, so such a wait exempts it.
  localparam int ANSWER_LIMIT = 8;
  localparam int RELEASE_LIMIT = 7;
  logic [3:0] wait_reg;
  logic overdue;

  always_ff @(posedge clk) begin
    if (!rst_n) wait_reg <= '0;
    else if ((req_valid & req_ready) != '0) wait_reg <= 4'd1;
    else if (rsp_valid != '0) wait_reg <= '0;
    else if (asked_reg && wait_reg != 4'd15) wait_reg <= wait_reg + 4'd1;
  end

  assign overdue = asked_reg && (wait_reg >= 4'(ANSWER_LIMIT)) && (rsp_valid == '0);

  free_at_flip :
  assert property (@(posedge clk) disable iff (!rst_n) (flip_req != '0) |-> !busy)
  else $error("builder busy in the cycle of its flip request");

  free_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (!busy || (stale && asked_reg)))
  else $error("builder busy in the cycle of done with no stale request outstanding");

  free_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) ended_reg |-> (!busy || asked_reg))
  else $error("builder busy after done with no request outstanding");

  free_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> ##[0:RELEASE_LIMIT] (!busy || overdue))
  else $error("builder busy 7 cycles after done with every port answer in time");

  // next build right behind a flip request
  logic flip_reg;

  always_ff @(posedge clk) flip_reg <= rst_n && (flip_req != '0);

  start_after_flip_request :
  cover property (@(posedge clk) rst_n && start && flip_reg);

endmodule

bind hdfe_lut_builder hdfe_builder_ready_check #(
    .NUM_ANT(NUM_ANT)
) u_builder_ready_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .req_valid(m_lut_req_valid),
    .req_ready(m_lut_req_ready),
    .rsp_valid(m_lut_rsp_valid),
    .flip_req (flip_req),
    .done     (done),
    .stale    (stale),
    .busy     (busy)
);
