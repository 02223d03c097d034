// solver multiply-subtract operations, each unit issues only some of them
/* verilator lint_off UNUSEDPARAM */
localparam [2:0] OP_LOAD = 3'd0;
localparam [2:0] OP_SCALE = 3'd1;
localparam [2:0] OP_UPDATE = 3'd2;
localparam [2:0] OP_COPY = 3'd3;
localparam [2:0] OP_WSCALE = 3'd4;
localparam [2:0] OP_BACK = 3'd5;
/* verilator lint_on UNUSEDPARAM */
