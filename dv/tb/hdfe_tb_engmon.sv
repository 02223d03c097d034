`timescale 1ps / 1ps

// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

// watches the controller so that a test can place a reset in a phase that
// bus polling cannot land in; nothing here is checked
module hdfe_tb_ctrl_mon
  import hdfe_tb_pkg::*;
#(
    parameter int NUM_ANT = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_ANT-1:0] path_rst_n,
    input logic [        3:0] phase,
    input logic               align_start,
    input logic               align_done,
    input logic               align_fail
);

  longint now;
  logic [3:0] last_phase;
  logic [NUM_ANT-1:0] last_rst_n;
  logic last_engine_rst_n;

  initial begin
    now = 0;
    last_phase = '0;
    last_rst_n = '1;
    last_engine_rst_n = 1'b1;
    mon_engine_resets = 0;
    mon_align_starts = 0;
    mon_align_cycles = -1;
    mon_evals = 0;
    for (int a = 0; a < 4; a++) begin
      mon_resets[a] = 0;
      mon_reset_at[a] = -1;
      mon_reset_phase[a] = -1;
    end
  end

  always @(posedge clk) begin
    now++;
    mon_now = now;
    mon_phase = int'(phase);
    if (align_start) begin
      mon_align_start_at = now;
      mon_align_starts++;
    end
    if (align_done && !align_fail) begin
      mon_align_done_at = now;
      mon_align_cycles  = now - mon_align_start_at;
    end
    if (phase == 4'd6 && last_phase != 4'd6) begin
      mon_eval_at = now;
      mon_evals++;
    end
    for (int a = 0; a < NUM_ANT; a++)
    if (last_rst_n[a] === 1'b1 && path_rst_n[a] === 1'b0) begin
      mon_reset_at[a] = now;
      mon_reset_phase[a] = int'(phase);
      mon_resets[a]++;
    end
    if (last_engine_rst_n === 1'b1 && rst_n === 1'b0) begin
      mon_engine_reset_at = now;
      mon_engine_resets++;
    end
    last_phase = phase;
    last_rst_n = path_rst_n;
    last_engine_rst_n = rst_n;
  end

endmodule

module hdfe_tb_builder_mon
  import hdfe_tb_pkg::*;
#(
    parameter int NUM_ANT = 4
) (
    input logic               clk,
    input logic               start,
    input logic [NUM_ANT-1:0] m_lut_req_valid,
    input logic [NUM_ANT-1:0] m_lut_req_ready,
    input logic               m_lut_req_write,
    input logic [NUM_ANT-1:0] flip_req
);

  longint now;

  initial begin
    now = 0;
    mon_builds = 0;
    mon_writes = 0;
    mon_flips = 0;
    mon_flip_at = -1;
  end

  always @(posedge clk) begin
    now++;
    if (start) begin
      mon_build_at = now;
      mon_builds++;
      mon_writes = 0;
    end
    if (|(m_lut_req_valid & m_lut_req_ready) && m_lut_req_write) begin
      if (mon_writes < MON_WRITES) mon_write_at[mon_writes] = now;
      mon_writes++;
    end
    if (|flip_req) begin
      mon_flip_at = now;
      mon_flips++;
    end
  end

endmodule

module hdfe_tb_solver_mon
  import hdfe_tb_pkg::*;
(
    input logic        clk,
    input logic        start,
    input logic        mat_we,
    input logic [10:0] mat_waddr
);

  longint now;

  initial begin
    now = 0;
    mon_solves = 0;
    mon_coef_writes = 0;
    mon_coef_first_at = -1;
    mon_coef_distance = -1;
  end

  always @(posedge clk) begin
    now++;
    if (start) begin
      mon_solve_at = now;
      mon_solves++;
      mon_coef_writes = 0;
    end
    if (mat_we && mat_waddr >= 11'd1024) begin
      if (mon_coef_writes == 0) begin
        mon_coef_first_at = now;
        mon_coef_distance = now - mon_solve_at;
      end
      mon_coef_writes++;
    end
  end

endmodule

bind hdfe_adapt_ctrl hdfe_tb_ctrl_mon #(
    .NUM_ANT(NUM_ANT)
) u_tb_ctrl_mon (
    .clk        (clk),
    .rst_n      (rst_n),
    .path_rst_n (path_rst_n),
    .phase      (phase),
    .align_start(align_start),
    .align_done (align_done),
    .align_fail (align_fail)
);

bind hdfe_lut_builder hdfe_tb_builder_mon #(
    .NUM_ANT(NUM_ANT)
) u_tb_builder_mon (
    .clk            (clk),
    .start          (start),
    .m_lut_req_valid(m_lut_req_valid),
    .m_lut_req_ready(m_lut_req_ready),
    .m_lut_req_write(m_lut_req_write),
    .flip_req       (flip_req)
);

bind hdfe_solver hdfe_tb_solver_mon u_tb_solver_mon (
    .clk      (clk),
    .start    (start),
    .mat_we   (mat_we),
    .mat_waddr(mat_waddr)
);
