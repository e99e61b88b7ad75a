module tb_model;
  import dsc_model_pkg::*;

  localparam string CASE_DIR = "dv/model/tests/cases/";
  localparam int CASE_COUNT = 17;
  localparam string CASE_NAMES[CASE_COUNT] = '{
      "fronthaul_one",
      "fronthaul_many",
      "pinned_placement",
      "miss_resync_commit",
      "best_effort_fill",
      "best_effort_items",
      "exact_time",
      "registers",
      "wavelengths",
      "protect_auto",
      "protect_forced",
      "protect_blackout",
      "protect_ports",
      "protect_commit_checks",
      "protect_move_switch",
      "held_lists",
      "discarded_builds"
  };

  dsc_model model;
  record_t expected[$];
  int errors;
  int checks;
  string case_name;
  int line_number;

  // REPORTING
  function automatic void fail(string message);
    errors++;
    $error("%s:%0d: %s", case_name, line_number, message);
  endfunction

  function automatic string record_text(record_t record);
    return $sformatf(
        "frame %0d start %0d size %0d flags %08b onu %0d profile %0d alloc %0d tag %0d/%0d wl %0d",
        record[127:96],
        record[95:80],
        record[79:64],
        record[63:56],
        record[55:48],
        record[47:46],
        record[45:32],
        record[15:7],
        record[6:0],
        record[17:16]
    );
  endfunction

  // PARSING HELPERS
  // Lines are split into words here, because a scan that runs out of text
  // reports no fields at all in one of the simulators.
  function automatic void split_words(string line, ref string words[$]);
    int first;
    bit blank;
    words.delete();
    first = -1;
    for (int c = 0; c <= line.len(); c++) begin
      blank = (c == line.len()) || line[c] inside {8'd9, 8'd10, 8'd13, 8'd32};
      if (blank && first >= 0) begin
        words.push_back(line.substr(first, c - 1));
        first = -1;
      end else if (!blank && first < 0) begin
        first = c;
      end
    end
  endfunction

  // A number is decimal, or hexadecimal after 0x.
  function automatic bit [63:0] decimal(string text);
    bit [63:0] number;
    number = '0;
    if (text.len() > 2 && text.substr(0, 1) == "0x")
      return hexadecimal(text.substr(2, text.len() - 1));
    for (int c = 0; c < text.len(); c++) begin
      if (text[c] < "0" || text[c] > "9") begin
        fail($sformatf("bad number %s", text));
        return '0;
      end
      number = number * 10 + 64'(text[c] - "0");
    end
    return number;
  endfunction

  function automatic bit [63:0] hexadecimal(string text);
    bit [63:0] number;
    byte character;
    number = '0;
    for (int c = 0; c < text.len(); c++) begin
      character = text[c];
      if (character >= "0" && character <= "9") number = {number[59:0], 4'(character - "0")};
      else if (character >= "a" && character <= "f")
        number = {number[59:0], 4'(character - "a" + 10)};
      else if (character >= "A" && character <= "F")
        number = {number[59:0], 4'(character - "A" + 10)};
      else begin
        fail($sformatf("bad hexadecimal number %s", text));
        return '0;
      end
    end
    return number;
  endfunction

  function automatic bit [7:0] parse_flags(string text);
    bit [7:0] flags;
    string letters;
    int found;
    letters = "PFSQRCEM";
    flags   = '0;
    if (text == "-") return flags;
    for (int c = 0; c < text.len(); c++) begin
      found = -1;
      for (int f = 0; f < 8; f++) if (text[c] == letters[f]) found = f;
      if (found < 0) fail($sformatf("unknown flag letter in %s", text));
      else flags[found] = 1'b1;
    end
    return flags;
  endfunction

  function automatic int counter_index(string name);
    string names[COUNTERS];
    names = '{
        "ADV_MALFORMED",
        "ADV_UNKNOWN",
        "ADV_ONU_MISMATCH",
        "ADV_ONU_INACTIVE",
        "ADV_OUT_OF_WINDOW",
        "ADV_LATE",
        "ADV_BANK_FULL",
        "STS_MALFORMED",
        "STS_UNKNOWN",
        "STS_STALE",
        "OUT_DUPLICATE",
        "OUT_STALE",
        "OUT_UNKNOWN",
        "OUT_TIMEOUT",
        "COLLISION",
        "DEADLINE_MISS",
        "RECORD_CAP",
        "COMMIT_REFUSED",
        "RESYNC",
        "TOD_ALARM",
        "IDLE_DROP",
        "STROBE_EARLY",
        "FLUSHED_REPORTS",
        "BLACKOUT_DROP",
        "STS_WRONG_PORT",
        "SWITCH"
    };
    foreach (names[k]) if (names[k] == name) return k;
    fail($sformatf("unknown counter %s", name));
    return 0;
  endfunction

  // ONE LINE OF A CASE
  function automatic void run_line(string line, ref bit in_list);
    string words[$];
    int size;
    bit [63:0] value[9];
    beat_t beats[$];
    record_t record;
    record_t seen[$];
    bit [31:0] data;
    bit [31:0] care;
    bit error;
    bit [31:0] ledger_value[4];
    string problem;

    split_words(line, words);
    size = words.size();
    if (size == 0 || words[0].substr(0, 0) == "#") return;

    case (words[0])
      "case": ;

      "model": begin
        if (size != 9 && size != 10) fail("model takes eight sizes and the wavelengths");
        else begin
          for (int k = 0; k < size - 1; k++) value[k] = decimal(words[1+k]);
          if (size == 9) value[8] = 1;
          model = new(
              int'(value[0]),
              int'(value[1]),
              int'(value[2]),
              int'(value[3]),
              int'(value[4]),
              int'(value[5]),
              int'(value[6]),
              int'(value[7]),
              int'(value[8])
          );
        end
      end

      "write", "error_write": begin
        if (size < 3 || size > 4) fail("write takes an address, data and strobes");
        else begin
          value[2] = (size == 4) ? hexadecimal(words[3]) : 64'hF;
          error = model.apb_write(16'(hexadecimal(words[1])), 32'(hexadecimal(words[2])),
                                  value[2][3:0]);
          checks++;
          if (error != (words[0] == "error_write"))
            fail($sformatf("write %s: PSLVERR %0d", words[1], error));
        end
      end

      "read": begin
        if (size != 3) fail("read takes an address and data");
        else begin
          value[1] = hexadecimal(words[2]);
          error = model.apb_read(16'(hexadecimal(words[1])), data, care);
          checks++;
          if (error) fail($sformatf("read %s: PSLVERR", words[1]));
          else if ((data & care) != (value[1][31:0] & care))
            fail($sformatf(
                 "read %s: %h, expected %h (care %h)", words[1], data, value[1][31:0], care));
        end
      end

      "error_read": begin
        error = model.apb_read(16'(hexadecimal(words[1])), data, care);
        checks++;
        if (!error) fail($sformatf("read %s: no PSLVERR", words[1]));
      end

      "adv": begin
        if (size != 5) fail("adv takes arrival, ONU, Alloc-ID and bytes");
        else begin
          for (int k = 0; k < 4; k++) value[k] = decimal(words[1+k]);
          beats.push_back(value[0]);
          beats.push_back({4'd1, 4'd0, value[1][7:0], 2'b00, value[2][13:0], 16'd0, value[3][15:0]
                          });
          model.adv_message(beats);
        end
      end

      "status": begin
        if (size != 5 && size != 6) fail("status takes frame, index, slot, occupancy and the port");
        else begin
          for (int k = 0; k < size - 1; k++) value[k] = decimal(words[1+k]);
          if (size == 5) value[4] = 0;
          beats.push_back({4'd2, 11'd0, value[4][0], value[1][8:0], value[2][6:0], value[0][31:0]});
          beats.push_back({40'd0, value[3][23:0]});
          model.sts_message(beats);
        end
      end

      "outcome": begin
        if (size != 7 && size != 8)
          fail("outcome takes frame, index, slot, received, granted, used and the port");
        else begin
          for (int k = 0; k < size - 1; k++) value[k] = decimal(words[1+k]);
          if (size == 7) value[6] = 0;
          beats.push_back({4'd3, 11'd0, value[6][0], value[1][8:0], value[2][6:0], value[0][31:0]});
          beats.push_back({31'd0, value[3][0], value[4][15:0], value[5][15:0]});
          model.sts_message(beats);
        end
      end

      "adv_beats", "sts_beats": begin
        for (int k = 1; k < size; k++) beats.push_back(hexadecimal(words[k]));
        if (words[0] == "adv_beats") model.adv_message(beats);
        else model.sts_message(beats);
      end

      // The fault levels are bit 0 for port 0 and bit 1 for port 1
      "strobe": begin
        if ((size != 4 && size != 5) || !(words[3] inside {"on_time", "missed", "dropped"}))
          fail("strobe takes frame, tod, on_time, missed or dropped, and the fault levels");
        else
          model.strobe(32'(decimal(words[1])), 16'd0, decimal(words[2]),
                       (words[3] == "missed") ? BUILD_MISSED :
                       (words[3] == "dropped") ? BUILD_DROPPED : BUILD_ON_TIME,
                       (size == 5) ? 2'(decimal(words[4])) : 2'b00);
        model.list_after_build = 1'b0;
      end

      // The list of the next strobe ends after the build that follows it starts
      "late_list": model.list_after_build = 1'b1;

      "fault_level": begin
        if (size != 3) fail("fault_level takes the levels and whether they are known");
        else model.fault_read_level(2'(decimal(words[1])), decimal(words[2]) != 0);
      end

      "tdest": begin
        checks++;
        if (size != 2) fail("tdest takes a port");
        else if (model.list_port() != decimal(words[1]))
          fail($sformatf("list on port %0d, expected %s", model.list_port(), words[1]));
      end

      "blackout": begin
        checks++;
        if (size != 3) fail("blackout takes an ONU and its blackout end");
        else if (model.blackout_end(int'(decimal(words[1]))) != int'(decimal(words[2])))
          fail($sformatf("ONU %s blackout end %0d, expected %s", words[1],
                         model.blackout_end(int'(decimal(words[1]))), words[2]));
      end

      "early_strobe": model.early_strobe();

      "never_started": model.build_never_started();

      "discarded": model.build_discarded();

      "list": begin
        expected.delete();
        in_list = 1'b1;
      end

      "record": begin
        if ((size != 10 && size != 11) || !in_list)
          fail("record takes nine fields and the wavelength inside a list");
        else begin
          record = '0;
          record[127:96] = 32'(decimal(words[1]));
          record[95:80] = 16'(decimal(words[2]));
          record[79:64] = 16'(decimal(words[3]));
          record[63:56] = parse_flags(words[4]);
          record[55:48] = 8'(decimal(words[5]));
          record[47:46] = 2'(decimal(words[6]));
          record[45:32] = 14'(decimal(words[7]));
          record[15:7] = 9'(decimal(words[8]));
          record[6:0] = 7'(decimal(words[9]));
          if (size == 11) record[17:16] = 2'(decimal(words[10]));
          expected.push_back(record);
        end
      end

      "end": begin
        in_list = 1'b0;
        model.get_list(seen);
        checks++;
        if (seen.size() != expected.size())
          fail($sformatf("list of %0d records, expected %0d", seen.size(), expected.size()));
        foreach (seen[k]) begin
          if (k >= expected.size()) fail($sformatf("extra %s", record_text(seen[k])));
          else if (seen[k] != expected[k])
            fail($sformatf(
                 "record %0d: %s, expected %s", k, record_text(seen[k]), record_text(expected[k])));
        end
        if (!model.check_list(seen, problem)) fail(problem);
      end

      "counter": begin
        if (size != 3) fail("counter takes a name and a value");
        else begin
          checks++;
          value[0] = decimal(words[2]);
          if (model.counter(counter_index(words[1])) != value[0][31:0])
            fail($sformatf(
                 "%s %0d, expected %0d",
                 words[1],
                 model.counter(
                     counter_index(words[1])
                 ),
                 value[0][31:0]
                 ));
        end
      end

      "ledger": begin
        if (size != 6) fail("ledger takes an index and four counts");
        else begin
          for (int k = 0; k < 5; k++) value[k] = decimal(words[1+k]);
          model.ledger(int'(value[0]), ledger_value[0], ledger_value[1], ledger_value[2],
                       ledger_value[3]);
          checks++;
          for (int k = 0; k < 4; k++)
          if (ledger_value[k] != value[1+k][31:0])
            fail($sformatf(
                 "ledger %0d: %0d %0d %0d %0d, expected %0d %0d %0d %0d",
                 value[0],
                 ledger_value[0],
                 ledger_value[1],
                 ledger_value[2],
                 ledger_value[3],
                 value[1],
                 value[2],
                 value[3],
                 value[4]
                 ));
          if (!model.check_ledger(problem)) fail(problem);
        end
      end

      "irq": begin
        checks++;
        if (model.irq() != decimal(words[1]) % 2) fail($sformatf("irq %0d", model.irq()));
      end

      default: fail($sformatf("unknown command %s", words[0]));
    endcase
  endfunction

  // CASE FILES
  task automatic run_case(string name);
    int file;
    string line;
    bit in_list;
    case_name = name;
    line_number = 0;
    in_list = 1'b0;
    file = $fopen({CASE_DIR, name, ".case"}, "r");
    if (file == 0) begin
      fail("cannot open the case file");
      return;
    end
    while (!$feof(
        file
    )) begin
      line = "";
      if ($fgets(line, file) == 0) break;
      line_number++;
      run_line(line, in_list);
    end
    $fclose(file);
    if (in_list) fail("list without end");
    $display("case %s: %0d lines", name, line_number);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    foreach (CASE_NAMES[k]) run_case(CASE_NAMES[k]);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "model self-test failed");
  end

endmodule
