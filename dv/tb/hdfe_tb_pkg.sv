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

endpackage
