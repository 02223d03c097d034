`include "hdfe_defs.vh"

module hdfe_tx_ingress (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        hw_rst_n,
    input  wire [    `HDFE_CPLX_W-1:0] s_axis_tdata,
    input  wire                        s_axis_tuser,
    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,
    input  wire                        slot_strobe,
    output wire                        accept,
    output wire                        accept_sos,
    input  wire                        land_tok,
    input  wire                        land_flip,
    input  wire                        adv,
    output wire                        ready_q,
    output wire [    `HDFE_CPLX_W-1:0] m_data,
    output wire [      `HDFE_SB_W-1:0] m_sb,
    output wire                        mark_enter,
    output wire [`HDFE_APB_DATA_W-1:0] stall_count,
    output wire [`HDFE_APB_DATA_W-1:0] gap_count
);

  localparam ENTRY_W = `HDFE_CPLX_W + `HDFE_SB_W;
  localparam COUNT_MAX = {`HDFE_APB_DATA_W{1'b1}};

  reg  [         ENTRY_W-1:0] entry0_reg;
  reg  [         ENTRY_W-1:0] entry0_next;
  reg  [         ENTRY_W-1:0] entry1_reg;
  reg  [         ENTRY_W-1:0] entry1_next;
  reg  [                 1:0] fill_reg;
  reg  [                 1:0] fill_next;
  reg                         tready_reg;
  reg                         ready_q_reg;
  reg                         force_reg;
  reg                         slot_pending_reg;
  reg                         started_reg;
  reg  [`HDFE_APB_DATA_W-1:0] stall_count_reg;
  reg  [`HDFE_APB_DATA_W-1:0] gap_count_reg;

  wire                        tready;
  wire                        push;
  wire                        pop;
  wire [      `HDFE_SB_W-1:0] mark;
  wire [         ENTRY_W-1:0] entry_in;

  // marking of the accepted sample
  // tready_reg is still high in the first cycle of a path reset, so the
  // port's tready is gated with the reset
  assign tready = tready_reg & rst_n;
  assign push = s_axis_tvalid & tready;
  assign pop = adv & ready_q_reg;

  assign mark[`HDFE_SB_SOS] = s_axis_tuser;
  assign mark[`HDFE_SB_SOT] = s_axis_tuser & (slot_pending_reg | slot_strobe);
  assign mark[`HDFE_SB_TOK] = land_tok | force_reg;
  assign mark[`HDFE_SB_FLIP] = land_flip | force_reg;
  assign mark[`HDFE_SB_FORCE] = force_reg;
  assign entry_in = {mark, s_axis_tdata};

  // two-entry buffer, entry0 is the head
  always @(*) begin
    entry0_next = entry0_reg;
    entry1_next = entry1_reg;
    fill_next   = fill_reg;
    case ({
      push, pop
    })
      2'b10: begin
        if (fill_reg == 2'd0) begin
          entry0_next = entry_in;
        end else begin
          entry1_next = entry_in;
        end
        fill_next = fill_reg + 2'd1;
      end
      2'b01: begin
        entry0_next = entry1_reg;
        fill_next   = fill_reg - 2'd1;
      end
      2'b11: begin
        if (fill_reg == 2'd1) begin
          entry0_next = entry_in;
        end else begin
          entry0_next = entry1_reg;
          entry1_next = entry_in;
        end
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    entry0_reg <= entry0_next;
    entry1_reg <= entry1_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg    <= 2'd0;
      tready_reg  <= 1'b0;
      ready_q_reg <= 1'b0;
      force_reg   <= 1'b1;
    end else begin
      fill_reg    <= fill_next;
      tready_reg  <= (fill_next != 2'd2);
      ready_q_reg <= (fill_next != 2'd0);
      if (push) begin
        force_reg <= 1'b0;
      end
    end
  end

  // pending slot strobe survives a path reset
  always @(posedge clk) begin
    if (!hw_rst_n) begin
      slot_pending_reg <= 1'b0;
    end else if (push & s_axis_tuser) begin
      slot_pending_reg <= 1'b0;
    end else if (slot_strobe) begin
      slot_pending_reg <= 1'b1;
    end
  end

  // stall and gap counters
  always @(posedge clk) begin
    if (!hw_rst_n) begin
      started_reg     <= 1'b0;
      stall_count_reg <= {`HDFE_APB_DATA_W{1'b0}};
      gap_count_reg   <= {`HDFE_APB_DATA_W{1'b0}};
    end else if (rst_n) begin
      if (push) begin
        started_reg <= 1'b1;
      end
      if (ready_q_reg && !adv && stall_count_reg != COUNT_MAX) begin
        stall_count_reg <= stall_count_reg + 1'b1;
      end
      if (started_reg && !ready_q_reg && gap_count_reg != COUNT_MAX) begin
        gap_count_reg <= gap_count_reg + 1'b1;
      end
    end
  end

  assign s_axis_tready = tready;
  assign accept = push;
  assign accept_sos = push & s_axis_tuser;
  assign ready_q = ready_q_reg;
  assign m_data = entry0_reg[`HDFE_CPLX_W-1:0];
  assign m_sb = entry0_reg[ENTRY_W-1:`HDFE_CPLX_W];
  assign mark_enter = push & (mark[`HDFE_SB_TOK] | mark[`HDFE_SB_FLIP] | mark[`HDFE_SB_FORCE]);
  assign stall_count = stall_count_reg;
  assign gap_count = gap_count_reg;

endmodule
