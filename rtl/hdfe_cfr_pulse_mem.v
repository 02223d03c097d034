`include "hdfe_defs.vh"

module hdfe_cfr_pulse_mem (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        hw_rst_n,
    input  wire                        tok_busy,
    input  wire                        act_bank,
    input  wire                        work_bank,
    input  wire [  `HDFE_CFR_GENS-1:0] gen_busy,
    input  wire [  `HDFE_CFR_GENS-1:0] gen_bank,
    input  wire [  `HDFE_CFR_GENS-1:0] gen_fetch_req,
    input  wire [5*`HDFE_CFR_GENS-1:0] gen_fetch_word,
    output wire [  `HDFE_CFR_GENS-1:0] fetch_grant,
    output wire [  `HDFE_CFR_GENS-1:0] fill_valid,
    output wire [               255:0] fill_data,
    input  wire                        s_pulse_req_valid,
    output wire                        s_pulse_req_ready,
    input  wire                        s_pulse_req_write,
    input  wire [                 6:0] s_pulse_req_addr,
    input  wire [`HDFE_AXI_DATA_W-1:0] s_pulse_req_wdata,
    input  wire [                 3:0] s_pulse_req_wen,
    output wire                        s_pulse_rsp_valid,
    output wire [`HDFE_AXI_DATA_W-1:0] s_pulse_rsp_rdata,
    output wire                        s_pulse_rsp_err
);

  localparam GENS = `HDFE_CFR_GENS;
  localparam DW = `HDFE_AXI_DATA_W;
  localparam WORD_W = 2 * DW;
  localparam RAM_DEPTH = 64;
  localparam RAM_ADDR_W = 6;

  reg     [       2:0] slot_reg;
  reg     [  GENS-1:0] fill_valid_reg;
  reg                  fill_bank_reg;

  reg                  op_valid_reg;
  reg                  op_write_reg;
  reg                  op_err_reg;
  reg                  op_bank_reg;
  reg     [       4:0] op_word_reg;
  reg                  op_half_reg;
  reg     [       3:0] op_wen_reg;
  reg     [    DW-1:0] op_wdata_reg;

  reg                  rsp_valid_reg;
  reg                  rsp_err_reg;
  reg     [    DW-1:0] rsp_rdata_reg;

  reg     [    DW-1:0] new_half;
  reg     [       1:0] bank_busy;

  wire                 take;
  wire                 req_bank;
  wire                 allowed;
  wire                 op_rmw;
  wire                 write_allowed;
  wire                 op_commit;
  wire                 slot_bank;
  wire    [       4:0] slot_word;
  wire                 slot_read;
  wire    [WORD_W-1:0] rdata0;
  wire    [WORD_W-1:0] rdata1;
  wire    [WORD_W-1:0] op_old;
  wire    [    DW-1:0] old_half;
  wire    [WORD_W-1:0] merged;

  wire    [       1:0] ram_en;
  wire    [       1:0] ram_we;
  wire    [       4:0] ram_word0;
  wire    [       4:0] ram_word1;

  integer              g;
  integer              j;

  // banks that a generator reads
  always @(*) begin
    bank_busy = 2'b00;
    for (g = 0; g < GENS; g = g + 1) begin
      if (gen_busy[g]) begin
        bank_busy[gen_bank[g]] = 1'b1;
      end
    end
  end

  // generator slot rotation
  assign slot_bank   = gen_bank[slot_reg];
  assign slot_word   = gen_fetch_word[5*slot_reg+:5];
  assign slot_read   = gen_fetch_req[slot_reg];
  assign fetch_grant = slot_read ? ({{(GENS - 1) {1'b0}}, 1'b1} << slot_reg) : {GENS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg       <= 3'd0;
      fill_valid_reg <= {GENS{1'b0}};
    end else begin
      slot_reg       <= slot_reg + 3'd1;
      fill_valid_reg <= fetch_grant;
    end
  end

  always @(posedge clk) begin
    if (slot_read) begin
      fill_bank_reg <= slot_bank;
    end
  end

  // bus requests, checked when taken and a write again when written
  assign op_rmw = op_valid_reg & op_write_reg & ~op_err_reg;
  assign write_allowed = rst_n & ~tok_busy & (act_bank != op_bank_reg) & (work_bank != op_bank_reg)
                         & ~bank_busy[op_bank_reg];
  assign op_commit = op_rmw & write_allowed;
  assign take = s_pulse_req_valid & ~op_rmw;
  assign req_bank = s_pulse_req_addr[6];
  assign allowed = rst_n & ~tok_busy & (act_bank != req_bank) & (work_bank != req_bank)
                   & ~bank_busy[req_bank];

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      op_valid_reg  <= 1'b0;
      rsp_valid_reg <= 1'b0;
    end else begin
      op_valid_reg  <= take;
      rsp_valid_reg <= op_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      op_write_reg <= s_pulse_req_write;
      op_err_reg   <= ~allowed;
      op_bank_reg  <= req_bank;
      op_word_reg  <= s_pulse_req_addr[5:1];
      op_half_reg  <= s_pulse_req_addr[0];
      op_wen_reg   <= s_pulse_req_wen;
      op_wdata_reg <= s_pulse_req_wdata;
    end
    if (op_valid_reg) begin
      rsp_err_reg   <= op_err_reg | (op_write_reg & ~write_allowed);
      rsp_rdata_reg <= (op_write_reg | op_err_reg) ? {DW{1'b0}} : old_half;
    end
  end

  // read-modify-write of one half word
  assign op_old   = op_bank_reg ? rdata1 : rdata0;
  assign old_half = op_half_reg ? op_old[WORD_W-1:DW] : op_old[DW-1:0];

  always @(*) begin
    for (j = 0; j < 4; j = j + 1) begin
      new_half[32*j+:32] = op_wen_reg[j] ? op_wdata_reg[32*j+:32] : old_half[32*j+:32];
    end
  end

  assign merged = op_half_reg ? {new_half, op_old[DW-1:0]} : {op_old[WORD_W-1:DW], new_half};

  // port of each bank, the bus first
  assign ram_en[0] = (take & allowed & ~req_bank) | (op_commit & ~op_bank_reg) | (slot_read & ~slot_bank);
  assign ram_en[1] = (take & allowed & req_bank) | (op_commit & op_bank_reg) | (slot_read & slot_bank);
  assign ram_we[0] = op_commit & ~op_bank_reg;
  assign ram_we[1] = op_commit & op_bank_reg;
  assign ram_word0 = (op_commit & ~op_bank_reg) ? op_word_reg :
                     (take & allowed & ~req_bank) ? s_pulse_req_addr[5:1] : slot_word;
  assign ram_word1 = (op_commit & op_bank_reg) ? op_word_reg :
                     (take & allowed & req_bank) ? s_pulse_req_addr[5:1] : slot_word;

  hdfe_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_ADDR_W)
  ) u_bank0 (
      .clk  (clk),
      .en   (ram_en[0]),
      .we   (ram_we[0]),
      .addr ({1'b0, ram_word0}),
      .wdata(merged),
      .rdata(rdata0)
  );

  hdfe_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_ADDR_W)
  ) u_bank1 (
      .clk  (clk),
      .en   (ram_en[1]),
      .we   (ram_we[1]),
      .addr ({1'b0, ram_word1}),
      .wdata(merged),
      .rdata(rdata1)
  );

  assign fill_valid = fill_valid_reg;
  assign fill_data = fill_bank_reg ? rdata1 : rdata0;
  assign s_pulse_req_ready = ~op_rmw;
  assign s_pulse_rsp_valid = rsp_valid_reg;
  assign s_pulse_rsp_rdata = rsp_rdata_reg;
  assign s_pulse_rsp_err = rsp_err_reg;

endmodule
