// Word offsets of the control and protection registers, included inside module bodies

// The access sequence and the register bank each use only some of these.
/* verilator lint_off UNUSEDPARAM */

// CONTROL REGISTER OFFSETS (word index)
localparam [3:0] REG_ID = 4'd0;
localparam [3:0] REG_PARAM0 = 4'd1;
localparam [3:0] REG_PARAM1 = 4'd2;
localparam [3:0] REG_PARAM2 = 4'd3;
localparam [3:0] REG_CTRL = 4'd4;
localparam [3:0] REG_STATUS = 4'd5;
localparam [3:0] REG_COMMIT = 4'd6;
localparam [3:0] REG_COMMIT_STATUS = 4'd7;
localparam [3:0] REG_CURRENT_FRAME = 4'd8;
localparam [3:0] REG_TOD_OFFSET = 4'd9;
localparam [3:0] REG_TOD_THRESHOLD = 4'd10;
localparam [3:0] REG_BUILD_CYCLES = 4'd11;
localparam [3:0] REG_IRQ_STATUS = 4'd12;
localparam [3:0] REG_IRQ_ENABLE = 4'd13;
localparam [3:0] REG_PARAM3 = 4'd14;

// PROTECTION REGISTER OFFSETS (word index from 0x0070)
localparam [1:0] REG_PROTECT_CTRL = 2'd0;
localparam [1:0] REG_FORCE_FRAME = 2'd1;
localparam [1:0] REG_FORCE = 2'd2;
localparam [1:0] REG_PROTECT_STATUS = 2'd3;

/* verilator lint_on UNUSEDPARAM */
