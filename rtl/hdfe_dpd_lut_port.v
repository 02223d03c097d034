`include "hdfe_defs.vh"

module hdfe_dpd_lut_port #(
    parameter integer NUM_LUT = 12
) (
    input  wire                        clk,
    input  wire                        hw_rst_n,
    input  wire                        path_rst_n,
    input  wire                        eng_owner,
    input  wire                        tok_busy,
    input  wire                        sw_flip_busy,
    input  wire                        act_bank,
    input  wire                        work_bank,
    input  wire                        s_lut_req_valid,
    output wire                        s_lut_req_ready,
    input  wire                        s_lut_req_write,
    input  wire [                 8:0] s_lut_req_addr,
    input  wire [`HDFE_AXI_DATA_W-1:0] s_lut_req_wdata,
    input  wire [                 3:0] s_lut_req_wen,
    output wire                        s_lut_rsp_valid,
    output wire [`HDFE_AXI_DATA_W-1:0] s_lut_rsp_rdata,
    output wire                        s_lut_rsp_err,
    input  wire                        s_bld_req_valid,
    output wire                        s_bld_req_ready,
    input  wire                        s_bld_req_write,
    input  wire [                 8:0] s_bld_req_addr,
    input  wire [`HDFE_AXI_DATA_W-1:0] s_bld_req_wdata,
    output wire                        s_bld_rsp_valid,
    output wire [`HDFE_AXI_DATA_W-1:0] s_bld_rsp_rdata,
    output wire                        s_bld_rsp_err,
    output wire                        bld_work_bank,
    output wire                        write_busy,
    output wire [         NUM_LUT-1:0] dp_wr_en,
    output wire [                 6:0] dp_wr_addr,
    output wire [                63:0] dp_wr_data
);

  localparam integer ENTRY_W = `HDFE_CPLX_W;
  localparam integer QUAD = 4;
  localparam integer MIRROR_ENTRIES = 8;
  localparam integer MIRROR_W = MIRROR_ENTRIES * ENTRY_W;
  localparam integer MIRROR_ADDR_W = 8;
  localparam integer STAGED = QUAD + 2;
  localparam [2:0] LAST_WORD = 3'd4;
  localparam [4:0] LUT_COUNT = NUM_LUT[4:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_REFUSE = 3'd1;
  localparam [2:0] ST_READ = 3'd2;
  localparam [2:0] ST_OWN = 3'd3;
  localparam [2:0] ST_MERGE = 3'd4;
  localparam [2:0] ST_WRITE = 3'd5;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  // bus and builder take turns when both wait
  reg bld_turn_reg;
  wire take_bld = s_bld_req_valid && (!s_lut_req_valid || bld_turn_reg);
  wire req_write = take_bld ? s_bld_req_write : s_lut_req_write;
  wire [8:0] req_addr = take_bld ? s_bld_req_addr : s_lut_req_addr;
  wire [`HDFE_AXI_DATA_W-1:0] req_wdata = take_bld ? s_bld_req_wdata : s_lut_req_wdata;
  wire [3:0] req_wen = take_bld ? 4'hf : s_lut_req_wen;

  // request fields
  wire req_bank = req_addr[8];
  wire [3:0] req_lut = req_addr[7:4];
  wire req_accept = (s_lut_req_valid || s_bld_req_valid) && (state_reg == ST_IDLE);
  wire lut_valid = ({1'b0, req_lut} < LUT_COUNT);
  wire read_refused = !path_rst_n || !lut_valid;
  wire flip_busy = tok_busy || sw_flip_busy;
  wire bank_busy = flip_busy || (req_bank == act_bank) || (req_bank == work_bank);
  wire write_refused = read_refused || bank_busy || (take_bld ? !eng_owner : eng_owner);
  wire refused = req_write ? write_refused : read_refused;

  reg [8:0] addr_reg;
  reg [`HDFE_AXI_DATA_W-1:0] wdata_reg;
  reg [3:0] wen_reg;
  reg [2:0] count_reg;

  wire half = addr_reg[0];
  wire [3:0] quad = addr_reg[3:0];

  // A flip requested in the cycle a write is taken is pending only from the
  // next cycle, so the write is checked again there, before the mirror write.
  reg write_busy_reg;
  reg rsp_bld_reg;
  wire held_bank = addr_reg[8];
  wire held_refused = !path_rst_n || flip_busy || (held_bank == act_bank) || (held_bank == work_bank) ||
      (rsp_bld_reg ? !eng_owner : eng_owner);

  always @(posedge clk) begin
    if (req_accept) begin
      addr_reg  <= req_addr;
      wdata_reg <= req_wdata;
      wen_reg   <= req_wen;
    end
  end

  // mirror, eight entries a word
  reg                      mirror_en;
  reg                      mirror_we;
  reg  [MIRROR_ADDR_W-1:0] mirror_addr;
  wire [     MIRROR_W-1:0] mirror_rdata;
  reg  [     MIRROR_W-1:0] merged;

  hdfe_ram_sp #(
      .WIDTH (MIRROR_W),
      .DEPTH (1 << MIRROR_ADDR_W),
      .ADDR_W(MIRROR_ADDR_W)
  ) u_mirror (
      .clk  (clk),
      .en   (mirror_en),
      .we   (mirror_we),
      .addr (mirror_addr),
      .wdata(merged),
      .rdata(mirror_rdata)
  );

  // the neighbour word holds entry 4q - 1 or 4q + 4, whichever the own word lacks
  wire [MIRROR_ADDR_W-1:0] own_word = req_addr[8:1];
  wire [MIRROR_ADDR_W-1:0] neighbour_word = req_addr[0] ? own_word + 1'b1 : own_word - 1'b1;

  always @(*) begin
    mirror_en   = 1'b0;
    mirror_we   = 1'b0;
    mirror_addr = addr_reg[8:1];
    case (state_reg)
      ST_IDLE: begin
        mirror_en   = req_accept;
        mirror_addr = req_write ? neighbour_word : own_word;
      end
      ST_OWN: begin
        mirror_en = 1'b1;
      end
      ST_MERGE: begin
        mirror_en = 1'b1;
        mirror_we = 1'b1;
      end
      default: begin
        mirror_en = 1'b0;
      end
    endcase
  end

  integer entry;

  always @(*) begin
    merged = mirror_rdata;
    for (entry = 0; entry < QUAD; entry = entry + 1) begin
      if (wen_reg[entry]) begin
        merged[(QUAD*half+entry)*ENTRY_W+:ENTRY_W] = wdata_reg[entry*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // entries 4q - 1 to 4q + 4 staged for the datapath words
  reg [ENTRY_W-1:0] neighbour_first_reg;
  reg [ENTRY_W-1:0] neighbour_last_reg;
  reg [ENTRY_W-1:0] staged_reg[0:STAGED-1];
  reg [ENTRY_W-1:0] staged_next[0:STAGED-1];

  always @(*) begin
    for (entry = 0; entry < QUAD; entry = entry + 1) begin
      staged_next[entry+1] = merged[(QUAD*half+entry)*ENTRY_W+:ENTRY_W];
    end
    if (half) begin
      staged_next[0] = merged[(QUAD-1)*ENTRY_W+:ENTRY_W];
      staged_next[STAGED-1] = (quad == 4'hf) ? merged[(MIRROR_ENTRIES-1)*ENTRY_W+:ENTRY_W] : neighbour_first_reg;
    end else begin
      staged_next[0]        = neighbour_last_reg;
      staged_next[STAGED-1] = merged[QUAD*ENTRY_W+:ENTRY_W];
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_OWN) begin
      neighbour_first_reg <= mirror_rdata[0+:ENTRY_W];
      neighbour_last_reg  <= mirror_rdata[(MIRROR_ENTRIES-1)*ENTRY_W+:ENTRY_W];
    end
    if (state_reg == ST_MERGE) begin
      for (entry = 0; entry < STAGED; entry = entry + 1) begin
        staged_reg[entry] <= staged_next[entry];
      end
    end
  end

  // datapath words 4q - 1 to 4q + 3 of the addressed lut
  wire [5:0] word_index = {quad, 2'b00} + {3'b000, count_reg} - 6'd1;
  wire       word_exists = (quad != 4'h0) || (count_reg != 3'd0);
  wire       dp_write = (state_reg == ST_WRITE) && word_exists;

  genvar lut;
  generate
    for (lut = 0; lut < NUM_LUT; lut = lut + 1) begin : g_wen
      assign dp_wr_en[lut] = dp_write && (addr_reg[7:4] == lut);
    end
  endgenerate

  assign dp_wr_addr = {addr_reg[8], word_index};
  assign dp_wr_data = {staged_reg[count_reg+1], staged_reg[count_reg]};

  // control
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (req_accept) begin
          if (refused) begin
            state_next = ST_REFUSE;
          end else if (req_write) begin
            state_next = ST_OWN;
          end else begin
            state_next = ST_READ;
          end
        end
      end
      ST_OWN: begin
        if (held_refused) begin
          state_next = ST_REFUSE;
        end else begin
          state_next = ST_MERGE;
        end
      end
      ST_MERGE: state_next = ST_WRITE;
      ST_WRITE: begin
        if (count_reg == LAST_WORD) begin
          state_next = ST_IDLE;
        end
      end
      default:  state_next = ST_IDLE;
    endcase
  end

  reg                        rsp_valid_reg;
  reg                        rsp_err_reg;
  reg [`HDFE_AXI_DATA_W-1:0] rsp_rdata_reg;

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      state_reg      <= ST_IDLE;
      count_reg      <= 3'd0;
      rsp_valid_reg  <= 1'b0;
      rsp_err_reg    <= 1'b0;
      rsp_bld_reg    <= 1'b0;
      bld_turn_reg   <= 1'b0;
      write_busy_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      write_busy_reg <= (state_next == ST_OWN) || (state_next == ST_MERGE) || (state_next == ST_WRITE);
      if (req_accept) begin
        rsp_bld_reg  <= take_bld;
        bld_turn_reg <= !take_bld;
      end
      count_reg <= (state_reg == ST_WRITE) ? count_reg + 3'd1 : 3'd0;
      rsp_valid_reg <= (state_reg == ST_REFUSE) || (state_reg == ST_READ) ||
                       ((state_reg == ST_WRITE) && (count_reg == LAST_WORD));
      rsp_err_reg <= (state_reg == ST_REFUSE);
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_READ) begin
      rsp_rdata_reg <= half ? mirror_rdata[`HDFE_AXI_DATA_W+:`HDFE_AXI_DATA_W] : mirror_rdata[0+:`HDFE_AXI_DATA_W];
    end else if (state_reg == ST_REFUSE) begin
      rsp_rdata_reg <= {`HDFE_AXI_DATA_W{1'b0}};
    end
  end

  assign s_lut_req_ready = (state_reg == ST_IDLE) && !take_bld;
  assign s_lut_rsp_valid = rsp_valid_reg && !rsp_bld_reg;
  assign s_lut_rsp_err   = rsp_err_reg;
  assign s_lut_rsp_rdata = rsp_rdata_reg;
  assign s_bld_req_ready = (state_reg == ST_IDLE) && (!s_lut_req_valid || bld_turn_reg);
  assign s_bld_rsp_valid = rsp_valid_reg && rsp_bld_reg;
  assign s_bld_rsp_err   = rsp_err_reg;
  assign s_bld_rsp_rdata = rsp_rdata_reg;
  assign bld_work_bank   = work_bank;
  assign write_busy      = write_busy_reg;

endmodule
