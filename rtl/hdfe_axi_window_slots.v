`include "hdfe_defs.vh"

module hdfe_axi_window_slots #(
    parameter ID_W   = 4,
    parameter SLOTS  = 8,
    parameter SLOT_W = 3,
    parameter RESP_W = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              alloc,
    input  wire              alloc_done,
    input  wire [RESP_W-1:0] alloc_resp,
    input  wire              alloc_last,
    input  wire [  ID_W-1:0] alloc_id,
    input  wire              rsp_valid,
    input  wire              rsp_err,
    input  wire              retire,
    output wire              room,
    output wire              fill_empty,
    output wire              fill_pop,
    output wire [SLOT_W-1:0] fill_slot,
    output wire [SLOT_W-1:0] head,
    output wire              head_done,
    output wire [RESP_W-1:0] head_resp,
    output wire              head_last,
    output wire [  ID_W-1:0] head_id
);

  // response slots, allocated in beat order
  reg  [       SLOTS-1:0] slot_done_reg;
  reg  [       SLOTS-1:0] slot_done_next;
  reg  [SLOTS*RESP_W-1:0] slot_resp_reg;
  reg  [SLOTS*RESP_W-1:0] slot_resp_next;
  reg  [       SLOTS-1:0] slot_last_reg;
  reg  [       SLOTS-1:0] slot_last_next;
  reg  [  SLOTS*ID_W-1:0] slot_id_reg;
  reg  [  SLOTS*ID_W-1:0] slot_id_next;
  reg  [      SLOT_W-1:0] head_reg;
  reg  [      SLOT_W-1:0] head_next;
  reg  [      SLOT_W-1:0] tail_reg;
  reg  [      SLOT_W-1:0] tail_next;
  reg  [        SLOT_W:0] used_reg;
  reg  [        SLOT_W:0] used_next;

  // slots waiting for a target response, oldest first
  reg  [SLOTS*SLOT_W-1:0] fill_slot_reg;
  reg  [SLOTS*SLOT_W-1:0] fill_slot_next;
  reg  [      SLOT_W-1:0] fill_head_reg;
  reg  [      SLOT_W-1:0] fill_head_next;
  reg  [      SLOT_W-1:0] fill_tail_reg;
  reg  [      SLOT_W-1:0] fill_tail_next;
  reg  [        SLOT_W:0] fill_count_reg;
  reg  [        SLOT_W:0] fill_count_next;

  wire                    fill_push = alloc & ~alloc_done;
  wire [      RESP_W-1:0] fill_resp = rsp_err ? `HDFE_AXI_RESP_SLVERR : `HDFE_AXI_RESP_OKAY;

  assign fill_empty = fill_count_reg == 0;
  assign fill_pop   = rsp_valid & ~fill_empty;
  assign fill_slot  = fill_slot_reg[fill_head_reg*SLOT_W+:SLOT_W];

  always @* begin
    slot_done_next = slot_done_reg;
    slot_resp_next = slot_resp_reg;
    slot_last_next = slot_last_reg;
    slot_id_next = slot_id_reg;
    head_next = head_reg;
    tail_next = tail_reg;
    if (alloc) begin
      slot_done_next[tail_reg] = alloc_done;
      slot_resp_next[tail_reg*RESP_W+:RESP_W] = alloc_resp;
      slot_last_next[tail_reg] = alloc_last;
      slot_id_next[tail_reg*ID_W+:ID_W] = alloc_id;
      tail_next = tail_reg + 1'b1;
    end
    if (fill_pop) begin
      slot_done_next[fill_slot] = 1'b1;
      slot_resp_next[fill_slot*RESP_W+:RESP_W] = fill_resp;
    end
    if (retire) begin
      slot_done_next[head_reg] = 1'b0;
      head_next = head_reg + 1'b1;
    end
    used_next = used_reg + {{SLOT_W{1'b0}}, alloc} - {{SLOT_W{1'b0}}, retire};
  end

  always @* begin
    fill_slot_next = fill_slot_reg;
    fill_head_next = fill_head_reg;
    fill_tail_next = fill_tail_reg;
    if (fill_push) begin
      fill_slot_next[fill_tail_reg*SLOT_W+:SLOT_W] = tail_reg;
      fill_tail_next = fill_tail_reg + 1'b1;
    end
    if (fill_pop) begin
      fill_head_next = fill_head_reg + 1'b1;
    end
    fill_count_next = fill_count_reg + {{SLOT_W{1'b0}}, fill_push} - {{SLOT_W{1'b0}}, fill_pop};
  end

  // control state
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_done_reg <= {SLOTS{1'b0}};
      head_reg <= {SLOT_W{1'b0}};
      tail_reg <= {SLOT_W{1'b0}};
      used_reg <= {(SLOT_W + 1) {1'b0}};
      fill_head_reg <= {SLOT_W{1'b0}};
      fill_tail_reg <= {SLOT_W{1'b0}};
      fill_count_reg <= {(SLOT_W + 1) {1'b0}};
    end else begin
      slot_done_reg <= slot_done_next;
      head_reg <= head_next;
      tail_reg <= tail_next;
      used_reg <= used_next;
      fill_head_reg <= fill_head_next;
      fill_tail_reg <= fill_tail_next;
      fill_count_reg <= fill_count_next;
    end
  end

  // payload
  always @(posedge clk) begin
    slot_resp_reg <= slot_resp_next;
    slot_last_reg <= slot_last_next;
    slot_id_reg   <= slot_id_next;
    fill_slot_reg <= fill_slot_next;
  end

  assign room = ~used_reg[SLOT_W];
  assign head = head_reg;
  assign head_done = slot_done_reg[head_reg];
  assign head_resp = slot_resp_reg[head_reg*RESP_W+:RESP_W];
  assign head_last = slot_last_reg[head_reg];
  assign head_id = slot_id_reg[head_reg*ID_W+:ID_W];

endmodule
