`timescale 1ps / 1ps

// testbench arithmetic mixes int, longint and vectors on purpose, and
// generator state is used only through inout arguments
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

module hdfe_tb_timing (
    input logic clk,
    output logic [63:0] time_count,
    output logic slot_strobe
);

  // requests are posted with nonblocking writes so that they always take
  // effect at the edge after the call, whatever the process order
  int jump_req;
  int hold_req;
  longint jump_delta;
  longint hold_length;
  longint unsigned slot_period;
  longint unsigned slot_phase;

  function automatic bit on_slot(input logic [63:0] count);
    if (slot_period == 0) return 1'b0;
    return ((count - slot_phase) % slot_period) == 0;
  endfunction

  initial begin
    logic [63:0] start;
    logic [63:0] next;
    int jump_ack;
    int hold_ack;
    longint hold_left;
    if (!$value$plusargs("TIME0=%h", start)) start = 64'h0000_0000_0000_1000;
    if (!$value$plusargs("SLOT_PERIOD=%d", slot_period)) slot_period = 0;
    if (!$value$plusargs("SLOT_PHASE=%d", slot_phase)) slot_phase = 0;
    jump_req = 0;
    hold_req = 0;
    jump_ack = 0;
    hold_ack = 0;
    hold_left = 0;
    time_count = start;
    slot_strobe = 1'b0;
    forever begin
      @(posedge clk);
      if (hold_req != hold_ack) begin
        hold_ack  = hold_req;
        hold_left = hold_length;
      end
      if (hold_left > 0) begin
        hold_left = hold_left - 1;
        next = time_count;
      end else if (jump_req != jump_ack) begin
        jump_ack = jump_req;
        next = time_count + 64'(jump_delta);
      end else begin
        next = time_count + 64'd1;
      end
      time_count  <= next;
      slot_strobe <= (next != time_count) && on_slot(next);
    end
  end

  // the count steps by delta instead of one at the next edge
  task automatic jump(input longint delta);
    jump_delta <= delta;
    jump_req   <= jump_req + 1;
    @(posedge clk);
  endtask

  // the count keeps its value across the next cycles edges
  task automatic hold(input longint cycles);
    hold_length <= cycles;
    hold_req <= hold_req + 1;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_slot(input longint unsigned period, input longint unsigned phase);
    slot_period = period;
    slot_phase  = phase;
  endtask

endmodule
