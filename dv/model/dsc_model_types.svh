// STORED ADVANCE REPORT
typedef struct {
  int index;
  int word;
  longint bytes;
  bit late;
  bit [3:0] generation;
} stored_report_t;

class dsc_bank;
  stored_report_t reports[$];
endclass

// PLACED SPAN
// A pinned grant, a quiet window or a fill fragment on the frame's timeline.
typedef struct {
  bit     quiet;
  bit     pinned;
  int     index;           // table index, or quiet window number
  int     slot;            // slot or fragment number
  int     start;           // first granted word
  int     span_start;      // first word with overhead
  int     words;
  longint bytes;
  int     cap;
  int     fixed;
  int     onu;
  int     profile;
  int     alloc_id;
  int     wavelength;
  bit     first;
  bit     status_request;
  bit     collision;
} span_t;

// BEST-EFFORT LIST ITEM
// One per entry and build. Each walk that grants the entry adds a part.
localparam int PART_FIRST = 0;  // assured or poll
localparam int PART_SHARE = 1;  // first class walk
localparam int PART_REST = 2;  // second class walk
localparam int PARTS = 3;

typedef struct {
  int index;
  int onu;
  int profile;
  int wavelength;
  int words;
  bit status_request;
  int part_words[PARTS];
  int part_from_demand[PARTS];
} list_item_t;

// GAP
typedef struct {
  int start;
  int stop;
  int left_onu;  // ONU of the grant ending at start, or -1
} gap_t;

// EXPOSURE OF ONE ENTRY IN ONE SENT FRAME
class dsc_exposure;
  bit [31:0] frame;
  bit [3:0] generation;
  longint remaining;
  longint tag_bytes[int];
  bit tag_received[int];
  int open_tags;
  bit closed;
  bit sending;  // its list is still being sent
endclass

// EXPOSURES OF ONE LIST NOT YET SENT
class dsc_list_exposure;
  bit [31:0] frame;
  longint bytes[int];
  longint tag_bytes[int][int];
  bit [3:0] generation[int];
  int exposed[$];  // entries exposed so far
  bit live;
  bit timed_out;   // a strobe closed its frame while it was being sent
  bit strobed;     // a strobe came while it was being sent
endclass

// ONE FRAME'S BUILD
class dsc_build;
  bit [31:0] frame;
  bit [15:0] epoch;
  bit port;
  dsc_config config_used;
  record_t records[$];
  longint record_bytes[$];
  longint scheduled[];
  int blackout[];  // blackout end of each ONU, 0 unless blacked out
endclass

// LOAD REPORT OF ONE BUILD
typedef struct {
  bit [31:0] pinned[MAX_WAVELENGTHS];
  bit [31:0] best_effort[MAX_WAVELENGTHS];
  bit [31:0] idle[MAX_WAVELENGTHS];
  bit [31:0] unserved[MAX_WAVELENGTHS];
  bit [31:0] frame;
} load_report_t;

// LAST PINNED SCHEDULE
class dsc_schedule_copy;
  bit [15:0] epoch;
  dsc_config config_used;
  record_t records[$];
  longint record_bytes[$];
endclass
