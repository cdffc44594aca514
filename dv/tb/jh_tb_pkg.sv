// Case files, stimulus helpers and the scoreboard of the top-level testbench.
package jh_tb_pkg;
  import jh_pkg::*;

  // ERROR COUNT
  int unsigned tb_errors = 0;

  function automatic void tb_fail(string message);
    tb_errors++;
    $error("%s", message);
  endfunction

  // RANDOM NUMBERS
  // A private xorshift keeps every handshake pattern identical across simulators.
  class jh_tb_random;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + (next() % (high - low + 1));
    endfunction

    function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  // STREAM SINK
  typedef enum {
    SINK_ALWAYS,
    SINK_RANDOM,
    SINK_STALLS
  } sink_mode_e;

  class jh_tb_sink;
    sink_mode_e mode;
    jh_tb_random random;
    bit ready;
    int unsigned remaining;

    function new(sink_mode_e mode_in, int unsigned seed);
      mode = mode_in;
      random = new(seed);
      ready = 1'b1;
      remaining = 0;
    endfunction

    // Ready for the next cycle
    function bit next();
      case (mode)
        SINK_ALWAYS: ready = 1'b1;
        SINK_RANDOM: ready = random.chance(50);
        default: begin
          if (remaining == 0) begin
            ready = !ready;
            remaining = ready ? random.range(1, 400) : random.range(200, 3000);
          end
          remaining--;
        end
      endcase
      return ready;
    endfunction
  endclass

  function automatic bit parse_sink(string text, output sink_mode_e mode);
    case (text)
      "always": mode = SINK_ALWAYS;
      "random": mode = SINK_RANDOM;
      "stalls": mode = SINK_STALLS;
      default:  return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic int bits_of(jh_mod_e modulation);
    case (modulation)
      MOD_QPSK: return 2;
      MOD_8PSK: return 3;
      MOD_16QAM: return 4;
      default: return 0;
    endcase
  endfunction

  // TEXT HELPERS
  function automatic string strip(string text);
    int first = 0;
    int last = text.len() - 1;
    while (first <= last && (text[first] == " " || text[first] == "\t")) first++;
    while (last >= first && (text[last] == " " || text[last] == "\t" || text[last] == "\n" ||
                             text[last] == 8'h0d))
    last--;
    return (last < first) ? "" : text.substr(first, last);
  endfunction

  function automatic bit is_blank(string text);
    string body = strip(text);
    return body.len() == 0 || body[0] == "#";
  endfunction

  // Whitespace-separated fields; $sscanf counts differ between simulators when fields run out
  function automatic void split(string text, ref string fields[$]);
    string field = "";
    fields = {};
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " " || text[i] == "\t" || text[i] == "\n" || text[i] == 8'h0d) begin
        if (field.len() != 0) fields.push_back(field);
        field = "";
      end else begin
        field = {field, string'(text[i])};
      end
    end
    if (field.len() != 0) fields.push_back(field);
  endfunction

  function automatic bit to_decimal(string text, output longint value);
    value = 0;
    return text.len() != 0 && $sscanf(text, "%d", value) == 1;
  endfunction

  function automatic bit to_hex(string text, output logic [63:0] value);
    value = 0;
    return text.len() != 0 && $sscanf(text, "%h", value) == 1;
  endfunction

  function automatic int hex_digit(byte character);
    if (character >= "0" && character <= "9") return character - "0";
    if (character >= "a" && character <= "f") return character - "a" + 10;
    if (character >= "A" && character <= "F") return character - "A" + 10;
    return -1;
  endfunction

  // CASE SETTINGS
  class jh_tb_case;
    string folder;
    longint cycles;
    sink_mode_e sink;
    sink_mode_e rec_sink;
    int unsigned seed;
    longint arrival_tol;
    longint freq_tol;
    longint power_tol;
    longint esn0_tol;
    bit llr_hard;
    bit packet_order_free = 1'b0;  // packets matched by frame and index
    bit status_counted = 1'b0;  // detected and missed may trade places, for the detection runs

    function new(string folder_in);
      folder = folder_in;
    endfunction

    // Reads case.txt and reports every missing or unreadable key
    function bit load();
      int fd;
      string line;
      string key;
      string value;
      bit seen[string];
      bit rec_sink_given = 1'b0;
      bit ok = 1'b1;
      string required[8] = '{
          "cycles",
          "sink",
          "seed",
          "arrival_tol",
          "freq_tol",
          "power_tol",
          "esn0_tol",
          "llr_check"
      };

      fd = $fopen({folder, "/case.txt"}, "r");
      if (fd == 0) begin
        tb_fail({"cannot open ", folder, "/case.txt"});
        return 1'b0;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        int equals = -1;
        if (is_blank(line)) continue;
        for (int i = 0; i < line.len(); i++) begin
          if (line[i] == "=") begin
            equals = i;
            break;
          end
        end
        if (equals < 1) begin
          tb_fail({"case.txt: unreadable line: ", strip(line)});
          ok = 1'b0;
          continue;
        end
        key = strip(line.substr(0, equals - 1));
        value = strip(line.substr(equals + 1, line.len() - 1));
        seen[key] = 1'b1;
        case (key)
          "cycles": void'($sscanf(value, "%d", cycles));
          "seed": void'($sscanf(value, "%d", seed));
          "arrival_tol": void'($sscanf(value, "%d", arrival_tol));
          "freq_tol": void'($sscanf(value, "%d", freq_tol));
          "power_tol": void'($sscanf(value, "%d", power_tol));
          "esn0_tol": void'($sscanf(value, "%d", esn0_tol));
          "sink": begin
            if (!parse_sink(value, sink)) begin
              tb_fail({"case.txt: unknown sink ", value});
              ok = 1'b0;
            end
          end
          "rec_sink": begin
            rec_sink_given = 1'b1;
            if (!parse_sink(value, rec_sink)) begin
              tb_fail({"case.txt: unknown rec_sink ", value});
              ok = 1'b0;
            end
          end
          "llr_check": begin
            if (value == "hard") llr_hard = 1'b1;
            else if (value == "none") llr_hard = 1'b0;
            else begin
              tb_fail({"case.txt: unknown llr_check ", value});
              ok = 1'b0;
            end
          end
          "status_check": begin
            if (value == "count") status_counted = 1'b1;
            else if (value == "exact") status_counted = 1'b0;
            else begin
              tb_fail({"case.txt: unknown status_check ", value});
              ok = 1'b0;
            end
          end
          "packet_order": begin
            if (value == "free") packet_order_free = 1'b1;
            else if (value == "fixed") packet_order_free = 1'b0;
            else begin
              tb_fail({"case.txt: unknown packet_order ", value});
              ok = 1'b0;
            end
          end
          default: $display("case.txt: key %s not used by the testbench", key);
        endcase
      end
      $fclose(fd);
      foreach (required[i]) begin
        if (!seen.exists(required[i])) begin
          tb_fail({"case.txt: missing key ", required[i]});
          ok = 1'b0;
        end
      end
      if (!rec_sink_given) rec_sink = sink;
      if (ok && cycles <= 0) begin
        tb_fail("case.txt: cycles must be positive");
        ok = 1'b0;
      end
      return ok;
    endfunction
  endclass

  // HOST ACTIONS
  typedef enum {
    HOST_WRITE,
    HOST_STROBE,
    HOST_READ,
    HOST_RESET,
    HOST_MEET
  } host_kind_e;

  typedef struct {
    longint cycle;
    host_kind_e kind;
    logic [AXIL_ADDR_W-1:0] addr;
    logic [AXIL_DATA_W-1:0] data;
    bit resp_given;
    logic [1:0] resp;
    bit time_window;  // host time read, checked against the cycles of the read
    bit exact;  // address and data must be taken in the action's own cycle
    logic [AXIL_DATA_W-1:0] data_new;  // value a meet writes
    logic [AXIL_DATA_W-1:0] mask;  // bits of a read that are checked
    int hold;  // cycles a meet holds rready low on its leading read, 0 for none
    int line;
  } host_action_t;

  function automatic bit load_host(string folder, ref host_action_t actions[$]);
    int fd;
    string line;
    int line_number = 0;
    bit ok = 1'b1;
    longint last_cycle = -1;

    fd = $fopen({folder, "/host.txt"}, "r");
    if (fd == 0) begin
      tb_fail({"cannot open ", folder, "/host.txt"});
      return 1'b0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      host_action_t action;
      string fields[$];
      logic [63:0] number;
      bit good;
      line_number++;
      if (is_blank(line)) continue;
      split(line, fields);
      action.line = line_number;
      action.resp_given = 1'b0;
      action.resp = 2'b00;
      action.addr = '0;
      action.data = '0;
      action.time_window = 1'b0;
      action.exact = 1'b0;
      action.data_new = '0;
      action.mask = '1;
      action.hold = 0;
      good = fields.size() >= 2 && to_decimal(fields[0], action.cycle);
      if (good && fields[1] == "strobe" && fields.size() == 2) begin
        action.kind = HOST_STROBE;
      end else if (good && fields[1] == "reset" && fields.size() == 3) begin
        longint length;
        action.kind = HOST_RESET;
        good &= to_decimal(fields[2], length) && length > 0;
        action.data = AXIL_DATA_W'(length);
      end else if (good && (fields[1] == "write" || fields[1] == "expect_read") &&
                   fields.size() inside {4, 5}) begin
        action.kind = (fields[1] == "write") ? HOST_WRITE : HOST_READ;
        good &= to_hex(fields[2], number);
        action.addr = number[AXIL_ADDR_W-1:0];
        good &= to_hex(fields[3], number);
        action.data = number[AXIL_DATA_W-1:0];
        if (fields.size() == 5) begin
          action.resp_given = 1'b1;
          if (fields[4] == "okay") action.resp = 2'b00;
          else if (fields[4] == "slverr") action.resp = 2'b10;
          else good = 1'b0;
        end
      end else if (good && ((fields[1] == "write_at" && fields.size() == 4) ||
                            (fields[1] == "read_at" && fields.size() inside {4, 5}))) begin
        action.kind  = (fields[1] == "write_at") ? HOST_WRITE : HOST_READ;
        action.exact = 1'b1;
        good &= to_hex(fields[2], number);
        action.addr = number[AXIL_ADDR_W-1:0];
        good &= to_hex(fields[3], number);
        action.data = number[AXIL_DATA_W-1:0];
        if (fields.size() == 5) begin
          good &= to_hex(fields[4], number);
          action.mask = number[AXIL_DATA_W-1:0];
        end
      end else if (good && fields[1] == "meet" && fields.size() == 6) begin
        longint hold;
        action.kind = HOST_MEET;
        good &= to_hex(fields[2], number);
        action.addr = number[AXIL_ADDR_W-1:0];
        good &= to_hex(fields[3], number);
        action.data = number[AXIL_DATA_W-1:0];
        good &= to_hex(fields[4], number);
        action.data_new = number[AXIL_DATA_W-1:0];
        good &= to_decimal(fields[5], hold) && hold >= 0;
        action.hold = int'(hold);
      end else if (good && fields[1] == "expect_time" && fields.size() == 3) begin
        action.kind = HOST_READ;
        action.time_window = 1'b1;
        good &= to_hex(fields[2], number);
        action.addr = number[AXIL_ADDR_W-1:0];
      end else begin
        good = 1'b0;
      end
      if (!good) begin
        tb_fail($sformatf("host.txt line %0d: unreadable: %s", line_number, strip(line)));
        ok = 1'b0;
        continue;
      end
      if (action.cycle < last_cycle) begin
        tb_fail($sformatf(
                "host.txt line %0d: cycle %0d before the previous action", line_number, action.cycle
                ));
        ok = 1'b0;
      end
      last_cycle = action.cycle;
      actions.push_back(action);
    end
    $fclose(fd);
    return ok;
  endfunction

  // EXPECTED RECORDS AND PACKETS
  typedef struct {
    longint departure;
    int frame;
    int index;
    int status;
    int dropped;
    bit measured[4];  // arrival, freq_error, power, esn0
    longint value[4];
    int ctx;
    int line;
  } record_exp_t;

  typedef struct {
    int frame;
    int index;
    int llr_count;
    int dropped;
    bit bits_given;
    bit bits[$];
    int line;
  } packet_exp_t;

  function automatic bit load_records(string folder, ref record_exp_t records[$]);
    int fd;
    string line;
    int line_number = 0;
    bit ok = 1'b1;

    fd = $fopen({folder, "/records.txt"}, "r");
    if (fd == 0) begin
      tb_fail({"cannot open ", folder, "/records.txt"});
      return 1'b0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      record_exp_t record;
      string fields[$];
      longint number[6];
      bit good;
      line_number++;
      if (is_blank(line)) continue;
      split(line, fields);
      good = fields.size() == 10;
      for (int i = 0; i < 5 && good; i++) good &= to_decimal(fields[i], number[i]);
      if (good) good &= to_decimal(fields[9], number[5]);
      record.line = line_number;
      for (int i = 0; i < 4 && good; i++) begin
        record.measured[i] = fields[5+i] != "x";
        record.value[i] = 0;
        if (record.measured[i]) good &= to_decimal(fields[5+i], record.value[i]);
      end
      if (!good) begin
        tb_fail($sformatf("records.txt line %0d: unreadable: %s", line_number, strip(line)));
        ok = 1'b0;
        continue;
      end
      record.departure = number[0];
      record.frame = int'(number[1]);
      record.index = int'(number[2]);
      record.status = int'(number[3]);
      record.dropped = int'(number[4]);
      record.ctx = int'(number[5]);
      records.push_back(record);
    end
    $fclose(fd);
    return ok;
  endfunction

  function automatic bit load_packets(string folder, ref packet_exp_t packets[$]);
    int fd;
    string line;
    int line_number = 0;
    bit ok = 1'b1;

    fd = $fopen({folder, "/packets.txt"}, "r");
    if (fd == 0) begin
      tb_fail({"cannot open ", folder, "/packets.txt"});
      return 1'b0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      packet_exp_t packet;
      string fields[$];
      string bits_text;
      longint number[4];
      bit good;
      line_number++;
      if (is_blank(line)) continue;
      split(line, fields);
      good = fields.size() == 5;
      for (int i = 0; i < 4 && good; i++) good &= to_decimal(fields[i], number[i]);
      if (!good) begin
        tb_fail($sformatf("packets.txt line %0d: unreadable: %s", line_number, strip(line)));
        ok = 1'b0;
        continue;
      end
      packet.frame = int'(number[0]);
      packet.index = int'(number[1]);
      packet.llr_count = int'(number[2]);
      packet.dropped = int'(number[3]);
      bits_text = fields[4];
      packet.line = line_number;
      packet.bits_given = bits_text != "-";
      packet.bits = {};

      // Bit i of the burst is bit i of the hex number, so the last digit holds bits 3 to 0
      if (packet.bits_given) begin
        for (int i = bits_text.len() - 1; i >= 0; i--) begin
          int digit = hex_digit(bits_text[i]);
          if (digit < 0) begin
            tb_fail($sformatf("packets.txt line %0d: bad hex digit", line_number));
            ok = 1'b0;
            break;
          end
          for (int b = 0; b < 4; b++) packet.bits.push_back(digit[b]);
        end
        if (packet.bits.size() < packet.llr_count) begin
          tb_fail($sformatf(
                  "packets.txt line %0d: %0d bits given for %0d LLRs",
                  line_number,
                  packet.bits.size(),
                  packet.llr_count
                  ));
          ok = 1'b0;
        end
      end
      packets.push_back(packet);
    end
    $fclose(fd);
    return ok;
  endfunction

  // PLAN COPY
  // The testbench keeps both banks as written through the host port, so every descriptor can be
  // checked against the entry of its frame. A frame whose bank is in doubt is not checked.
  localparam int PLAN_WINDOW_BASE = 'h10000;
  localparam int PLAN_COMMIT_ADDR = 'h0034;
  localparam int STROBE_SPACING_CYCLES = FRAME_LEAD / TICKS_PER_CYCLE;
  localparam int COMMIT_MARGIN_CYCLES = 4;  // a commit this close to a strobe may go either way

  typedef logic [AXIL_DATA_W-1:0] entry_words_t[4];

  class jh_tb_plan_copy;
    entry_words_t banks[2][int];  // entry index to words, written entries only
    bit written[2][int];
    int shadow = 0;
    int active = -1;
    bit pending = 1'b0;
    int pending_count = 0;
    int active_count = 0;
    longint commit_cycle = -1000000;
    longint last_strobe = 0;
    bit strobe_seen = 1'b0;
    int frame = 0;
    entry_words_t frames[int][int];  // frame to entry index to words
    bit frame_known[int];

    function void reset();
      foreach (banks[b]) begin
        banks[b].delete();
        written[b].delete();
      end
      shadow = 0;
      active = -1;
      pending = 1'b0;
      strobe_seen = 1'b0;
      frame = 0;
    endfunction

    // A write that the block answered OKAY
    function void write(longint now, logic [AXIL_ADDR_W-1:0] addr, logic [AXIL_DATA_W-1:0] data);
      if (addr >= PLAN_WINDOW_BASE) begin
        int entry = (addr - PLAN_WINDOW_BASE) >> 4;
        int word = addr[3:2];
        if (!written[shadow].exists(entry)) begin
          banks[shadow][entry]   = '{default: 'x};
          written[shadow][entry] = 1'b1;
        end
        banks[shadow][entry][word] = data;
      end else if (addr == PLAN_COMMIT_ADDR) begin
        pending = 1'b1;
        pending_count = data[PLAN_COUNT_W-1:0];
        commit_cycle = now;
      end
    endfunction

    function void strobe(longint now);
      bit doubt;
      if (strobe_seen && now - last_strobe < STROBE_SPACING_CYCLES) return;
      strobe_seen = 1'b1;
      last_strobe = now;
      frame++;
      doubt = now - commit_cycle <= COMMIT_MARGIN_CYCLES && now - commit_cycle >= -COMMIT_MARGIN_CYCLES;
      if (pending && !doubt) begin
        int old_active = active;
        active = shadow;
        active_count = pending_count;
        shadow = (old_active < 0) ? 1 - active : old_active;
        pending = 1'b0;
      end
      frame_known[frame] = !doubt && active >= 0;
      frames[frame].delete();
      if (active >= 0) begin
        entry_words_t bank[int] = banks[active];
        foreach (bank[entry]) if (entry < active_count) frames[frame][entry] = bank[entry];
      end
    endfunction

    function bit lookup(int frame_number, int index, output entry_words_t words);
      if (!frame_known.exists(frame_number) || !frame_known[frame_number]) return 1'b0;
      if (!frames[frame_number].exists(index)) return 1'b0;
      words = frames[frame_number][index];
      return !$isunknown(words[0]) && !$isunknown(words[2]);
    endfunction
  endclass

  // SCOREBOARD
  class jh_tb_scoreboard;
    jh_tb_case settings;
    jh_tb_plan_copy plan = new();
    int descriptors_matched = 0;
    record_exp_t records[$];
    packet_exp_t packets[$];
    int record_next = 0;
    int packet_next = 0;
    int records_checked = 0;
    int packets_checked = 0;
    int bit_errors = 0;
    bit check_departure;
    int record_ctx[string];  // context of each detected record, by frame and index
    int status_differences = 0;  // detected against missed, counted and not failed
    bit extra_packets[string];  // packets of detections that the case does not expect
    int packet_ctx[string];

    // Packet being received
    bit in_packet = 1'b0;
    jh_descriptor_t descriptor;
    logic [LLR_W-1:0] llrs[$];
    int beats = 0;
    logic [AXIS_KEEP_W-1:0] last_keep;
    longint packet_start = 0;

    // Received records and packets, for the measurement scripts
    int records_fd = 0;
    int packets_fd = 0;

    function new(jh_tb_case settings_in);
      settings = settings_in;
      check_departure = settings.rec_sink == SINK_ALWAYS;
    endfunction

    function void open_outputs(string records_file, string packets_file);
      records_fd = $fopen(records_file, "w");
      packets_fd = $fopen(packets_file, "w");
      if (records_fd == 0 || packets_fd == 0)
        tb_fail("cannot write the received records and packets");
    endfunction

    function bit load();
      bit ok = load_records(settings.folder, records);
      ok &= load_packets(settings.folder, packets);
      $display("scoreboard: %0d records and %0d packets expected, departures %s", records.size(),
               packets.size(), string'(check_departure ? "checked exactly" : "not timed"));
      return ok;
    endfunction

    function string key(int frame, int index);
      return $sformatf("%0d:%0d", frame, index);
    endfunction

    function void cross_check_ctx(int frame, int index);
      string id = key(frame, index);
      if (record_ctx.exists(id) && packet_ctx.exists(id) && record_ctx[id] != packet_ctx[id])
        tb_fail($sformatf(
                "frame %0d index %0d: record context %0d, descriptor context %0d",
                frame,
                index,
                record_ctx[id],
                packet_ctx[id]
                ));
    endfunction

    function void check_field(string name, int line, longint got, longint expected,
                              longint tolerance);
      longint difference = got - expected;
      if (difference < 0) difference = -difference;
      if (difference > tolerance)
        tb_fail($sformatf(
                "record (records.txt line %0d): %s %0d, expected %0d within %0d",
                line,
                name,
                got,
                expected,
                tolerance
                ));
    endfunction

    // One record beat, taken in case cycle now
    function void record_beat(longint now, logic [AXIS_W-1:0] data);
      jh_record_t got = jh_record_t'(data);
      record_exp_t expected;
      longint measured[4];
      longint tolerance[4];
      string names[4] = '{"arrival", "freq_error", "power", "esn0"};

      if (record_next >= records.size()) begin
        tb_fail($sformatf(
                "cycle %0d: unexpected record frame %0d index %0d status %0d",
                now,
                got.frame,
                got.index,
                got.status
                ));
        return;
      end
      expected = records[record_next++];
      records_checked++;

      if (got.frame != expected.frame || got.index != expected.index)
        tb_fail($sformatf(
                "cycle %0d: record frame %0d index %0d, expected frame %0d index %0d",
                now,
                got.frame,
                got.index,
                expected.frame,
                expected.index
                ));
      if (got.status != expected.status && settings.status_counted &&
          got.status inside {STATUS_DETECTED, STATUS_MISSED} &&
          expected.status inside {STATUS_DETECTED, STATUS_MISSED})
        status_differences++;
      else if (got.status != expected.status)
        tb_fail($sformatf(
                "cycle %0d: record frame %0d index %0d status %0d, expected %0d",
                now,
                got.frame,
                got.index,
                got.status,
                expected.status
                ));
      if (got.dropped != expected.dropped[0])
        tb_fail($sformatf(
                "cycle %0d: record frame %0d index %0d dropped %0d, expected %0d",
                now,
                got.frame,
                got.index,
                got.dropped,
                expected.dropped
                ));
      if (got.ctx != expected.ctx)
        tb_fail($sformatf(
                "cycle %0d: record frame %0d index %0d context %0d, expected %0d",
                now,
                got.frame,
                got.index,
                got.ctx,
                expected.ctx
                ));
      if (check_departure && now != expected.departure)
        tb_fail($sformatf(
                "record frame %0d index %0d departed in cycle %0d, expected %0d",
                got.frame,
                got.index,
                now,
                expected.departure
                ));
      if (got.reserved != 0) tb_fail($sformatf("cycle %0d: record reserved bit set", now));

      measured = '{got.arrival, got.freq_error, got.power, got.esn0};
      if (records_fd != 0)
        $fdisplay(
            records_fd,
            "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            now,
            int'(got.frame),
            int'(got.index),
            int'(got.status),
            int'(got.dropped),
            measured[0],
            measured[1],
            measured[2],
            measured[3],
            int'(got.ctx)
        );
      tolerance = '{settings.arrival_tol, settings.freq_tol, settings.power_tol, settings.esn0_tol};
      if (got.status == STATUS_DETECTED) begin
        record_ctx[key(got.frame, got.index)] = got.ctx;
        cross_check_ctx(got.frame, got.index);
        for (int i = 0; i < 4; i++)
        if (expected.measured[i])
          check_field(names[i], expected.line, measured[i], expected.value[i], tolerance[i]);
      end else begin
        // Undetected records carry zero measurements whatever the case says
        for (int i = 0; i < 4; i++)
        if (measured[i] != 0)
          tb_fail($sformatf(
                  "cycle %0d: record frame %0d index %0d status %0d has %s %0d",
                  now,
                  got.frame,
                  got.index,
                  got.status,
                  names[i],
                  measured[i]
                  ));
        if (got.status inside {STATUS_INVALID, STATUS_LATE, STATUS_NO_CONTEXT,
                               STATUS_FRAME_ENDED} && got.ctx != 0)
          tb_fail($sformatf(
                  "cycle %0d: rejected record frame %0d index %0d has context %0d",
                  now,
                  got.frame,
                  got.index,
                  got.ctx
                  ));
      end
    endfunction

    // One soft-bit beat, taken in case cycle now
    function void llr_beat(longint now, logic [AXIS_W-1:0] data, logic [AXIS_KEEP_W-1:0] keep,
                           logic last, logic user);
      if (user) begin
        if (in_packet) tb_fail($sformatf("cycle %0d: descriptor inside a packet", now));
        in_packet = 1'b1;
        descriptor = jh_descriptor_t'(data);
        llrs = {};
        beats = 0;
        packet_start = now;
      end else begin
        if (!in_packet) begin
          tb_fail($sformatf("cycle %0d: soft-bit beat outside a packet", now));
          return;
        end
        beats++;
        last_keep = keep;
        for (int i = 0; i < LLR_PER_BEAT; i++) begin
          if (keep[i]) begin
            logic [7:0] byte_value = data[8*i+:8];
            if (byte_value[7:5] != {3{byte_value[5]}} || byte_value == 8'he0)
              tb_fail(
                  $sformatf(
                  "cycle %0d: LLR byte %0d is 0x%02h, not a 6-bit LLR within 31", now, i, byte_value
                  ));
            llrs.push_back(byte_value[LLR_W-1:0]);
          end
        end
      end
      if (last) begin
        packet_end(now);
        in_packet = 1'b0;
      end
    endfunction

    // The expected packet for the descriptor now received, in list order or by frame and index
    bit packet_taken[int];

    function bit next_expected_packet(output packet_exp_t expected);
      if (!settings.packet_order_free) begin
        if (packet_next >= packets.size()) return 1'b0;
        expected = packets[packet_next++];
        return 1'b1;
      end
      foreach (packets[i]) begin
        if (!packet_taken.exists(
                i
            ) && packets[i].frame == descriptor.frame && packets[i].index == descriptor.index) begin
          packet_taken[i] = 1'b1;
          packet_next++;
          expected = packets[i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Descriptor fields against the plan entry of its frame
    function void check_descriptor(longint now);
      entry_words_t words;
      if (!plan.lookup(descriptor.frame, descriptor.index, words)) return;
      descriptors_matched++;
      if (descriptor.tick != words[0] || descriptor.length != words[2][12:0] ||
          descriptor.rate != words[2][17:16] || descriptor.modulation != words[2][21:20] ||
          descriptor.bin != words[2][28:24])
        tb_fail($sformatf(
                "cycle %0d: descriptor frame %0d index %0d has tick %0d length %0d rate %0d modulation %0d bin %0d, plan entry words 0x%08h 0x%08h",
                now,
                descriptor.frame,
                descriptor.index,
                descriptor.tick,
                descriptor.length,
                descriptor.rate,
                descriptor.modulation,
                descriptor.bin,
                words[0],
                words[2]
                ));
    endfunction

    function void packet_end(longint now);
      packet_exp_t expected;
      int expected_beats;
      int per_symbol = bits_of(descriptor.modulation);

      if (descriptor.reserved != 0)
        tb_fail($sformatf("cycle %0d: descriptor reserved bits 0x%06h", now, descriptor.reserved));
      if (llrs.size() != descriptor.llr_count)
        tb_fail($sformatf(
                "cycle %0d: descriptor says %0d LLRs, packet holds %0d",
                now,
                descriptor.llr_count,
                llrs.size()
                ));
      expected_beats = (descriptor.llr_count + LLR_PER_BEAT - 1) / LLR_PER_BEAT;
      if (beats != expected_beats)
        tb_fail($sformatf(
                "cycle %0d: packet has %0d LLR beats for %0d LLRs", now, beats, descriptor.llr_count
                ));
      // An 8PSK packet's last beat may end inside a symbol, so tkeep follows the LLR count alone.
      if (descriptor.llr_count != 0 && beats == expected_beats &&
          last_keep != AXIS_KEEP_W'((17'(1) << ((descriptor.llr_count - 1) % LLR_PER_BEAT + 1)) - 1))
        tb_fail(
            $sformatf(
            "cycle %0d: last beat tkeep 0x%04h for %0d LLRs", now, last_keep, descriptor.llr_count
            ));
      if (descriptor.dropped && descriptor.llr_count != 0)
        tb_fail($sformatf("cycle %0d: dropped packet with llr_count %0d", now, descriptor.llr_count
                ));
      if (!descriptor.dropped && descriptor.llr_count != (descriptor.length - PREAMBLE_LEN) *
          per_symbol)
        tb_fail($sformatf(
                "cycle %0d: llr_count %0d for length %0d and modulation %0d",
                now,
                descriptor.llr_count,
                descriptor.length,
                descriptor.modulation
                ));

      if (packets_fd != 0) begin
        $fwrite(packets_fd, "%0d %0d %0d %0d ", descriptor.frame, descriptor.index,
                descriptor.llr_count, descriptor.dropped);
        // An empty string literal is a NUL byte, which simulators print differently, so the
        // separators are written only where they are wanted.
        foreach (llrs[i]) begin
          if (i != 0) $fwrite(packets_fd, ",");
          $fwrite(packets_fd, "%0d", $signed(llrs[i]));
        end
        if (llrs.size() == 0) $fwrite(packets_fd, "-");
        $fwrite(packets_fd, "\n");
      end

      check_descriptor(now);
      packet_ctx[key(descriptor.frame, descriptor.index)] = descriptor.ctx;
      cross_check_ctx(descriptor.frame, descriptor.index);

      if (!next_expected_packet(expected)) begin
        if (settings.status_counted) begin
          extra_packets[key(descriptor.frame, descriptor.index)] = 1'b1;
          return;
        end
        tb_fail($sformatf(
                "cycle %0d: unexpected packet frame %0d index %0d",
                now,
                descriptor.frame,
                descriptor.index
                ));
        return;
      end
      packets_checked++;
      if (descriptor.frame != expected.frame || descriptor.index != expected.index)
        tb_fail($sformatf(
                "cycle %0d: packet frame %0d index %0d, expected frame %0d index %0d",
                now,
                descriptor.frame,
                descriptor.index,
                expected.frame,
                expected.index
                ));
      if (descriptor.llr_count != expected.llr_count)
        tb_fail($sformatf(
                "cycle %0d: packet frame %0d index %0d llr_count %0d, expected %0d",
                now,
                descriptor.frame,
                descriptor.index,
                descriptor.llr_count,
                expected.llr_count
                ));
      if (descriptor.dropped != expected.dropped[0])
        tb_fail($sformatf(
                "cycle %0d: packet frame %0d index %0d dropped %0d, expected %0d",
                now,
                descriptor.frame,
                descriptor.index,
                descriptor.dropped,
                expected.dropped
                ));

      // Hard decisions
      if (settings.llr_hard && expected.bits_given && llrs.size() == expected.llr_count) begin
        int errors = 0;
        int first_error = -1;
        for (int i = 0; i < llrs.size(); i++) begin
          bit decision = llrs[i][LLR_W-1];
          if (decision != expected.bits[i]) begin
            errors++;
            if (first_error < 0) first_error = i;
          end
        end
        bit_errors += errors;
        if (errors != 0)
          tb_fail($sformatf(
                  "packet frame %0d index %0d: %0d of %0d hard decisions wrong, first at LLR %0d",
                  descriptor.frame,
                  descriptor.index,
                  errors,
                  llrs.size(),
                  first_error
                  ));
      end
    endfunction

    // A packet cut by a hardware reset is not compared
    function void hard_reset(longint now);
      if (in_packet)
        $display(
            "cycle %0d: packet frame %0d index %0d cut by the reset",
            now,
            descriptor.frame,
            descriptor.index
        );
      in_packet = 1'b0;
    endfunction

    // End of the run
    function void finish(longint now);
      if (in_packet)
        tb_fail($sformatf(
                "packet frame %0d index %0d still open at the end (started cycle %0d)",
                descriptor.frame,
                descriptor.index,
                packet_start
                ));
      if (record_next < records.size())
        tb_fail($sformatf(
                "%0d records never arrived, first frame %0d index %0d due cycle %0d",
                records.size() - record_next,
                records[record_next].frame,
                records[record_next].index,
                records[record_next].departure
                ));
      // A counted run needs a packet for every detected record and a detected record for every packet
      if (settings.status_counted) begin
        foreach (packets[i])
        if (!packet_taken.exists(i) && record_ctx.exists(key(packets[i].frame, packets[i].index)))
          tb_fail(
              $sformatf(
              "frame %0d index %0d detected without a packet", packets[i].frame, packets[i].index));
        foreach (extra_packets[id])
        if (!record_ctx.exists(id)) tb_fail({"packet ", id, " without a detected record"});
        $display("scoreboard: %0d records detected against missed or the reverse, counted",
                 status_differences);
      end else if (packet_next < packets.size()) begin
        int first = packet_next;
        if (settings.packet_order_free)
          foreach (packets[i])
          if (!packet_taken.exists(i)) begin
            first = i;
            break;
          end
        tb_fail($sformatf(
                "%0d packets never arrived, first frame %0d index %0d",
                packets.size() - packet_next,
                packets[first].frame,
                packets[first].index
                ));
      end
      if (records_fd != 0) $fclose(records_fd);
      if (packets_fd != 0) $fclose(packets_fd);
      $display("scoreboard: %0d descriptors compared with their plan entries", descriptors_matched);
      $display("scoreboard: %0d records and %0d packets checked, %0d hard-decision errors",
               records_checked, packets_checked, bit_errors);
    endfunction
  endclass

endpackage
