// RESET AND STOP
function void dsc_model::protect_reset();
  active_port = 1'b0;
  auto_enable = 1'b0;
  hold_off = '0;
  force_frame_reg = '0;
  force_port_reg = 1'b0;
  foreach (fault_count[p]) fault_count[p] = 0;
  auto_request = 1'b0;
  force_pending = 1'b0;
  force_port = 1'b0;
  force_frame = '0;
  force_refused = 1'b0;
  last_cause = '0;
  switch_frame = '0;
  port_frames.delete();
  port_of_frame.delete();
  fault_level = '0;
  fault_level_known = 1'b0;
endfunction

// A forced command stays pending across a stop.
function void dsc_model::protect_stop();
  foreach (fault_count[p]) fault_count[p] = 0;
  auto_request = 1'b0;
  port_frames.delete();
  port_of_frame.delete();
endfunction

// FAULT SAMPLES AT AN ACCEPTED STROBE
// The request is made with the port that is active at the strobe and
// replaces the request of the strobe before.
function void dsc_model::sample_faults(bit [1:0] fault);
  for (int p = 0; p < 2; p++)
    if (!fault[p]) fault_count[p] = 0;
    else if (fault_count[p] < FAULT_COUNT_MAX) fault_count[p]++;
  auto_request = auto_enable && (fault_count[active_port] >= int'(hold_off) + 1) &&
      !fault[!active_port];
endfunction

// PORT OF EACH FRAME
function void dsc_model::keep_port(bit [31:0] frame);
  port_frames.push_back(frame);
  port_of_frame.push_back(active_port);
  while (port_frames.size() > outcome_frames + 1) begin
    void'(port_frames.pop_front());
    void'(port_of_frame.pop_front());
  end
endfunction

// The latest strobe of the message's frame decides. A frame of no kept
// strobe is not checked.
function bit dsc_model::wrong_port(bit [31:0] frame, bit port);
  for (int k = port_frames.size() - 1; k >= 0; k--)
    if (port_frames[k] == frame) return port_of_frame[k] != port;
  return 1'b0;
endfunction

// FORCED COMMAND
// Refused by the PASSED rule of a commit, against the latest build started.
function void dsc_model::issue_force();
  if (running && build_since_running && !frame_gt(force_frame_reg, started_frame)) begin
    force_refused = 1'b1;
    count(COMMIT_REFUSED);
    return;
  end
  force_pending = 1'b1;
  force_port = force_port_reg;
  force_frame = force_frame_reg;
  force_refused = 1'b0;
endfunction

// SWITCH DECISION AT A BUILD START
// Takes the automatic request and a due forced command. A command naming
// the active port is taken and does nothing.
function bit dsc_model::take_switch(bit [31:0] frame, output bit [1:0] cause);
  cause = '0;
  if (auto_request) cause[0] = 1'b1;
  auto_request = 1'b0;
  if (force_pending && frame_ge(frame, force_frame)) begin
    if (force_port != active_port) cause[1] = 1'b1;
    force_pending = 1'b0;
  end
  return cause != 0;
endfunction

// Whether the build of a frame would switch the port, or switch anything,
// if it started now
function bit dsc_model::port_switch_due(bit [31:0] frame);
  if (auto_request) return 1'b1;
  return force_pending && frame_ge(frame, force_frame) && force_port != active_port;
endfunction

function bit dsc_model::build_switches(bit [31:0] frame);
  return port_switch_due(frame) || (commit_pending && frame_ge(frame, commit_frame));
endfunction

// STATUS
function bit [31:0] dsc_model::protect_status(output bit [31:0] care_mask);
  bit [31:0] word;
  word = '0;
  care_mask = '1;
  word[0] = active_port;
  word[1] = force_pending;
  word[2] = force_port;
  word[3] = force_refused;
  word[5:4] = fault_level;
  word[9:8] = last_cause;
  if (!force_pending) care_mask[2] = 1'b0;
  if (!fault_level_known) care_mask[5:4] = 2'b00;
  return word;
endfunction

function void dsc_model::fault_read_level(bit [1:0] level, bit known);
  fault_level = level;
  fault_level_known = known;
endfunction
