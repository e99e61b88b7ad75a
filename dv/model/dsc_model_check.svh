// RECORD LIST INVARIANTS
// Each wavelength's records form one group. Within a group no two bursts
// overlap, overhead included, every span lies in [0, FL), and every pinned
// record starts on its slot word PHASE + j * SPACING. A built list starts at
// group FRAME mod WAVELENGTHS, and every list follows the rotating order.
function bit dsc_model::check_records(record_t records[$], dsc_config config_used,
                                      output string problem);
  record_t record;
  bit [7:0] flags;
  int start;
  int size;
  int onu;
  int wavelength;
  int span_start;
  int last_end;
  int last_start;
  int last_onu;
  bit last_grant;
  int index;
  int slot;
  int group;
  int first_group;
  int offset;
  int last_offset;
  problem = "";
  group = -1;
  first_group = 0;
  last_offset = -1;

  foreach (records[k]) begin
    record = records[k];
    flags = record[63:56];
    start = record[95:80];
    size = record[79:64];
    onu = record[55:48];
    wavelength = record[17:16];

    if (flags[FLAG_EMPTY]) begin
      if (records.size() != 1) begin
        problem = $sformatf("record %0d: empty record in a list of %0d", k, records.size());
        return 1'b0;
      end
      continue;
    end

    // Groups
    if (wavelength >= wavelengths) begin
      problem = $sformatf("record %0d: wavelength %0d", k, wavelength);
      return 1'b0;
    end
    if (wavelength != group) begin
      if (group < 0)
        first_group = flags[FLAG_REPEAT] ? wavelength : int'(record[127:96] % 32'(wavelengths));
      offset = (wavelength - first_group + wavelengths) % wavelengths;
      if (offset <= last_offset) begin
        problem = $sformatf("record %0d: group %0d out of the order that starts at %0d", k,
                            wavelength, first_group);
        return 1'b0;
      end
      last_offset = offset;
      group = wavelength;
      last_end = 0;
      last_start = -1;
      last_onu = -1;
      last_grant = 1'b0;
    end

    if (size == 0) begin
      problem = $sformatf("record %0d: size 0", k);
      return 1'b0;
    end
    if (start <= last_start) begin
      problem = $sformatf("record %0d: start %0d not after %0d", k, start, last_start);
      return 1'b0;
    end
    if (start + size > config_used.fl) begin
      problem =
          $sformatf("record %0d: [%0d, %0d) passes FL %0d", k, start, start + size, config_used.fl);
      return 1'b0;
    end
    if (!flags[FLAG_QUIET] && onu < onus && config_used.wavelength(onu) != wavelength) begin
      problem = $sformatf("record %0d: ONU %0d on wavelength %0d, not %0d", k, onu, wavelength,
                          config_used.wavelength(onu));
      return 1'b0;
    end

    if (flags[FLAG_QUIET] || flags[FLAG_FIRST]) begin
      span_start = flags[FLAG_QUIET] ? start : start - config_used.profile_overhead[record[47:46]];
      if (span_start < 0) begin
        problem = $sformatf("record %0d: overhead starts before word 0", k);
        return 1'b0;
      end
    end else begin
      span_start = start;
      if (!last_grant || last_onu != onu || last_end != start) begin
        problem = $sformatf("record %0d: at %0d joins no burst of ONU %0d", k, start, onu);
        return 1'b0;
      end
    end
    if (span_start < last_end) begin
      problem = $sformatf("record %0d: span from %0d overlaps the burst ending at %0d", k,
                          span_start, last_end);
      return 1'b0;
    end

    if (flags[FLAG_PINNED]) begin
      index = record[15:7];
      slot  = record[6:0];
      if (index >= fh_allocs || !config_used.fh_enable[index] ||
          slot >= config_used.fh_splits[index] || start != config_used.slot_start(
              index, slot
          )) begin
        problem = $sformatf("record %0d: pinned tag %0d/%0d at word %0d is off its slot", k, index,
                            slot, start);
        return 1'b0;
      end
      if (onu != config_used.fh_onu[index] || record[45:32] != config_used.fh_alloc_id[index]) begin
        problem = $sformatf("record %0d: pinned tag %0d has ONU %0d, Alloc-ID %0d", k, index, onu,
                            record[45:32]);
        return 1'b0;
      end
    end

    last_start = start;
    last_end   = start + size;
    last_onu   = onu;
    last_grant = !flags[FLAG_QUIET];
  end
  return 1'b1;
endfunction

function bit dsc_model::check_list(record_t records[$], output string problem);
  return check_records(records, last_list_config, problem);
endfunction

// LEDGER CONSERVATION
function bit dsc_model::check_ledger(output string problem);
  bit [31:0] balance;
  problem = "";
  run_waiting_build();
  for (int i = 0; i < fh_allocs; i++) begin
    balance = delivered[i] + flushed[i] + 32'(outstanding_bytes(i));
    if (balance != reported[i]) begin
      problem = $sformatf(
          "entry %0d: reported %0d, delivered %0d + flushed %0d + outstanding %0d",
          i,
          reported[i],
          delivered[i],
          flushed[i],
          outstanding_bytes(
              i
          )
      );
      return 1'b0;
    end
  end
  return 1'b1;
endfunction
