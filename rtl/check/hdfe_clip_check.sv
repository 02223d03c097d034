`include "hdfe_defs.vh"

module hdfe_clip_check (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   hw_rst_n,
    input logic                   adv,
    // only the CLIP_CEIL word is used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`HDFE_GRP_W-1:0] act_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ `HDFE_SB_W-1:0] s_sb,
    input logic [`HDFE_DAC_W-1:0] m_data,
    input logic [ `HDFE_SB_W-1:0] m_sb,
    input logic [           31:0] clip_count
);

  localparam int LATENCY = 11;
  localparam logic [15:0] CEIL_RESET = 16'h7fff;

  // ceiling in force for every pair in flight
  logic [15:0] ceil_now;
  logic [15:0] ceil_pipe[LATENCY];
  logic [`HDFE_SB_W-1:0] sb_pipe[LATENCY];
  logic [15:0] ceil_in;

  assign ceil_in = s_sb[`HDFE_SB_TOK] ? act_grp[`HDFE_GRP_CLIP_CEIL*32+:16] : ceil_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ceil_now <= CEIL_RESET;
      for (int i = 0; i < LATENCY; i++) begin
        ceil_pipe[i] <= '0;
        sb_pipe[i]   <= '0;
      end
    end else if (adv) begin
      ceil_now     <= ceil_in;
      ceil_pipe[0] <= ceil_in;
      sb_pipe[0]   <= s_sb;
      for (int i = 1; i < LATENCY; i++) begin
        ceil_pipe[i] <= ceil_pipe[i-1];
        sb_pipe[i]   <= sb_pipe[i-1];
      end
    end
  end

  function automatic logic [32:0] power(input logic [31:0] sample);
    logic signed [15:0] re;
    logic signed [15:0] im;
    re = sample[15:0];
    im = sample[31:16];
    power = 33'(re * re) + 33'(im * im);
  endfunction

  logic [32:0] ceil_sq;
  logic [32:0] power_early;
  logic [32:0] power_late;

  assign ceil_sq = 33'(ceil_pipe[LATENCY-1]) * 33'(ceil_pipe[LATENCY-1]);
  assign power_early = power(m_data[31:0]);
  assign power_late = power(m_data[63:32]);

  // bound
  early_within_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) power_early <= ceil_sq)
  else $error("clip output above the ceiling: %0d > %0d", power_early, ceil_sq);

  late_within_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) power_late <= ceil_sq)
  else $error("clip output above the ceiling: %0d > %0d", power_late, ceil_sq);

  sideband_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_sb == sb_pipe[LATENCY-1])
  else $error("clip sideband out of step");

  // counter
  count_steps_with_adv :
  assert property (@(posedge clk) disable iff (!hw_rst_n) !adv |=> $stable(clip_count))
  else $error("clip count moved without adv");

  count_never_falls :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      (clip_count <= 32'hffff_fffd) |=> (clip_count - $past(
      clip_count
  )) <= 32'd2)
  else $error("clip count stepped by more than two or fell");

  count_saturates :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      (clip_count == 32'hffff_ffff) |=> (clip_count == 32'hffff_ffff))
  else $error("clip count wrapped");

  count_held_in_reset :
  assert property (@(posedge clk) disable iff (!hw_rst_n) !rst_n |=> $stable(clip_count))
  else $error("clip count changed in a path reset");

endmodule

bind hdfe_polar_clip hdfe_clip_check u_clip_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .hw_rst_n  (hw_rst_n),
    .adv       (adv),
    .act_grp   (act_grp),
    .s_sb      (s_sb),
    .m_data    (m_data),
    .m_sb      (m_sb),
    .clip_count(clip_count)
);
