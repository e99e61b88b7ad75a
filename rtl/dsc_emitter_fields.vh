// Encodings shared by the emitter's modules

// Each emitter module includes the whole set and uses only what it needs.
/* verilator lint_off UNUSEDPARAM */

// BUFFER STATES
localparam [1:0] BUFFER_FREE = 2'd0;
localparam [1:0] BUFFER_FILLING = 2'd1;
localparam [1:0] BUFFER_READY = 2'd2;
localparam [1:0] BUFFER_SENDING = 2'd3;

// LIST SOURCES, AS ON list_source AND list_choice_source
localparam [1:0] SOURCE_BUILD = 2'd0;
localparam [1:0] SOURCE_REPEAT = 2'd1;
localparam [1:0] SOURCE_EMPTY = 2'd2;
localparam [1:0] SOURCE_NONE = 2'd3;  // a strobe that gets no list, on list_choice_source only

// WHERE A LIST IS READ FROM
localparam [1:0] READ_BUFFER = 2'd0;
localparam [1:0] READ_COPY = 2'd1;
localparam [1:0] READ_NONE = 2'd2;
/* verilator lint_on UNUSEDPARAM */
