`timescale 1ps / 1ps

// testbench arithmetic mixes int, longint and vectors on purpose, and
// generator state is used only through inout arguments
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

package hdfe_tb_pkg;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // xorshift32, so every model keeps its own reproducible sequence
  function automatic logic [31:0] rand_next(inout logic [31:0] state);
    logic [31:0] x;
    x = (state == 32'd0) ? 32'h1234_5678 : state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    state = x;
    return x;
  endfunction

  function automatic bit rand_percent(inout logic [31:0] state, input int percent);
    logic [31:0] draw;
    draw = rand_next(state);
    return (draw % 100) < percent;
  endfunction

  function automatic logic [31:0] seed_mix(input int seed, input int salt);
    logic [31:0] state;
    state = 32'h9e37_79b9 * (seed + 1) + 32'h85eb_ca6b * (salt + 1);
    void'(rand_next(state));
    void'(rand_next(state));
    return state;
  endfunction

  // DECERR over SLVERR over OKAY
  function automatic logic [1:0] resp_worst(input logic [1:0] a, input logic [1:0] b);
    if (a == RESP_DECERR || b == RESP_DECERR) return RESP_DECERR;
    if (a == RESP_SLVERR || b == RESP_SLVERR) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  function automatic string resp_name(input logic [1:0] resp);
    case (resp)
      RESP_OKAY: return "OKAY";
      RESP_SLVERR: return "SLVERR";
      RESP_DECERR: return "DECERR";
      default: return "EXOKAY";
    endcase
  endfunction

  // engine events seen by the monitors bound into the engine, stamped with
  // the monitors' own count of clock edges
  localparam int MON_WRITES = 256;
  longint mon_now;
  int mon_phase;
  longint mon_align_start_at;
  longint mon_align_done_at;
  longint mon_align_cycles;
  int mon_align_starts;
  longint mon_eval_at;
  int mon_evals;
  longint mon_reset_at[4];
  int mon_reset_phase[4];
  int mon_resets[4];
  longint mon_build_at;
  int mon_builds;
  int mon_writes;
  longint mon_write_at[MON_WRITES];
  longint mon_flip_at;
  int mon_flips;
  longint mon_engine_reset_at;
  int mon_engine_resets;
  longint mon_solve_at;
  int mon_solves;
  longint mon_coef_first_at;
  longint mon_coef_distance;
  int mon_coef_writes;

endpackage
