`include "hdfe_defs.vh"

module hdfe_ingress_check (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        hw_rst_n,
    input logic                        s_axis_tvalid,
    input logic                        s_axis_tready,
    input logic                        s_axis_tuser,
    input logic                        accept,
    input logic                        accept_sos,
    input logic                        adv,
    input logic                        ready_q,
    input logic                        mark_enter,
    input logic [                 1:0] fill_reg,
    input logic [`HDFE_APB_DATA_W-1:0] stall_count,
    input logic [`HDFE_APB_DATA_W-1:0] gap_count
);

  logic accepted_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) accepted_since_reset <= 1'b0;
    else if (accept) accepted_since_reset <= 1'b1;
  end

  // handshake
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axis_tready)
  else $error("tready high after a reset cycle");

  accept_is_handshake :
  assert property (@(posedge clk) accept == (s_axis_tvalid && s_axis_tready))
  else $error("accept differs from the stream handshake");

  accept_sos_is_tuser :
  assert property (@(posedge clk) accept_sos == (accept && s_axis_tuser))
  else $error("accept_sos differs from tuser");

  // skid buffer
  fill_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) fill_reg <= 2'd2)
  else $error("skid buffer overflow");

  ready_q_matches :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q == (fill_reg != 2'd0))
  else $error("ready_q does not match the buffer");

  advance_needs_sample :
  assert property (@(posedge clk) disable iff (!rst_n) adv |-> ready_q)
  else $error("advance with no sample waiting");

  no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_reg == 2'd0 || adv) |=> s_axis_tready)
  else $error("tready low while the path drains the buffer");

  // forced token after a path reset
  first_sample_forced :
  assert property (@(posedge clk) disable iff (!rst_n) accept && !accepted_since_reset |-> mark_enter)
  else $error("first sample after a reset not marked");

  // counters
  stall_count_steps :
  assert property (@(posedge clk) disable iff (!hw_rst_n) 1 |=> stall_count == $past(
      stall_count
  ) || stall_count == $past(
      stall_count
  ) + 1)
  else $error("stall count jumped");

  gap_count_steps :
  assert property (@(posedge clk) disable iff (!hw_rst_n) 1 |=> gap_count == $past(
      gap_count
  ) || gap_count == $past(
      gap_count
  ) + 1)
  else $error("gap count jumped");

  stall_counted :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      rst_n && ready_q && !adv && !(&stall_count) |=> stall_count == $past(
      stall_count
  ) + 1)
  else $error("stall not counted");

  stall_count_held_in_reset :
  assert property (@(posedge clk) disable iff (!hw_rst_n) !rst_n |=> $stable(stall_count))
  else $error("stall count changed in a path reset");

  gap_count_held_in_reset :
  assert property (@(posedge clk) disable iff (!hw_rst_n) !rst_n |=> $stable(gap_count))
  else $error("gap count changed in a path reset");

endmodule

bind hdfe_tx_ingress hdfe_ingress_check u_ingress_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .hw_rst_n     (hw_rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tuser (s_axis_tuser),
    .accept       (accept),
    .accept_sos   (accept_sos),
    .adv          (adv),
    .ready_q      (ready_q),
    .mark_enter   (mark_enter),
    .fill_reg     (fill_reg),
    .stall_count  (stall_count),
    .gap_count    (gap_count)
);
