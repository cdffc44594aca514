// Stream holds and port expectations read from a case's optional expect.txt.
package jh_tb_expect_pkg;
  import jh_pkg::*;
  import jh_tb_pkg::*;

  typedef enum {
    EXPECT_HOLD_LLR,
    EXPECT_HOLD_REC,
    EXPECT_IRQ,
    EXPECT_GAIN,
    EXPECT_GAIN_HOLD,
    EXPECT_GAIN_NO_RISE,
    EXPECT_GAIN_RISE_STEP,
    EXPECT_NO_CLIP,
    EXPECT_UPSET
  } expect_kind_e;

  typedef struct {
    expect_kind_e kind;
    longint first;
    longint last;  // inclusive
    longint value;
    int line;
  } expect_item_t;

  // Lines are "<first> <last> <kind> [value]" in case cycles, both ends included:
  //   hold llr | hold rec     the sink's tready is low in those cycles
  //   irq <0|1>               irq at that level in every cycle of the range
  //   gain <word>             amp_gain equals the word in every cycle of the range
  //   gain_hold               amp_gain never changes from one cycle to the next in the range
  //   gain_no_rise            amp_gain never rises from one cycle to the next in the range
  //   gain_rise_step <codes>  amp_gain rises by at most that many codes per change in the range
  //   no_clip                 no amplifier output sample is clipped in the range
  //   upset <value>           the configuration copy named by JH_TB_UPSET_TARGET is forced to
  //                           the value at the falling edge of the first cycle and released
  class jh_tb_expect;
    expect_item_t items[$];
    logic [GAIN_W-1:0] gain_before;
    bit gain_known = 1'b0;
    bit reported[int];  // each line reports its first failure only
    longint checked[int];  // cycles checked per line

    function bit load(string folder);
      int fd;
      string line;
      int line_number = 0;
      bit ok = 1'b1;

      fd = $fopen({folder, "/expect.txt"}, "r");
      if (fd == 0) return 1'b1;
      while ($fgets(
          line, fd
      ) > 0) begin
        expect_item_t item;
        string fields[$];
        logic [63:0] number;
        bit good;
        line_number++;
        if (is_blank(line)) continue;
        split(line, fields);
        item.line = line_number;
        item.value = 0;
        good = fields.size() >= 3 && to_decimal(fields[0], item.first) &&
            to_decimal(fields[1], item.last) && item.last >= item.first;
        if (good && fields[2] == "hold" && fields.size() == 4 && fields[3] inside {"llr", "rec"})
          item.kind = (fields[3] == "llr") ? EXPECT_HOLD_LLR : EXPECT_HOLD_REC;
        else if (good && fields[2] == "irq" && fields.size() == 4) begin
          item.kind = EXPECT_IRQ;
          good &= to_decimal(fields[3], item.value) && item.value inside {0, 1};
        end else if (good && fields[2] == "gain" && fields.size() == 4) begin
          item.kind = EXPECT_GAIN;
          good &= to_decimal(fields[3], item.value);
        end else if (good && fields[2] == "gain_hold" && fields.size() == 3)
          item.kind = EXPECT_GAIN_HOLD;
        else if (good && fields[2] == "gain_no_rise" && fields.size() == 3)
          item.kind = EXPECT_GAIN_NO_RISE;
        else if (good && fields[2] == "gain_rise_step" && fields.size() == 4) begin
          item.kind = EXPECT_GAIN_RISE_STEP;
          good &= to_decimal(fields[3], item.value);
        end else if (good && fields[2] == "no_clip" && fields.size() == 3)
          item.kind = EXPECT_NO_CLIP;
        else if (good && fields[2] == "upset" && fields.size() == 4) begin
          item.kind = EXPECT_UPSET;
          good &= to_hex(fields[3], number);
          item.value = longint'(number);
        end else good = 1'b0;
        if (!good) begin
          tb_fail($sformatf("expect.txt line %0d: unreadable: %s", line_number, strip(line)));
          ok = 1'b0;
          continue;
        end
        checked[item.line] = 0;
        items.push_back(item);
      end
      $fclose(fd);
      $display("expect.txt: %0d lines", items.size());
      return ok;
    endfunction

    function bit hold(expect_kind_e kind, longint now);
      foreach (items[i])
      if (items[i].kind == kind && now >= items[i].first && now <= items[i].last) return 1'b1;
      return 1'b0;
    endfunction

    // Value to force in this cycle, if an upset is due
    function bit upset(longint now, output longint value);
      foreach (items[i])
      if (items[i].kind == EXPECT_UPSET && now == items[i].first) begin
        value = items[i].value;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void fail_once(expect_item_t item, string message);
      if (reported.exists(item.line)) return;
      reported[item.line] = 1'b1;
      tb_fail($sformatf("expect.txt line %0d: %s", item.line, message));
    endfunction

    // Ports of the cycle that just ended; clipped counts the amplifier's clipped samples in it
    function void check(longint now, logic irq, logic [GAIN_W-1:0] gain, int clipped);
      foreach (items[i]) begin
        expect_item_t item = items[i];
        if (now < item.first || now > item.last) continue;
        case (item.kind)
          EXPECT_IRQ:
          if (irq !== 1'(item.value))
            fail_once(item, $sformatf("cycle %0d: irq %b, expected %0d", now, irq, item.value));
          EXPECT_GAIN:
          if (gain !== GAIN_W'(item.value))
            fail_once(item, $sformatf("cycle %0d: amp_gain %0d, expected %0d", now, gain, item.value
                      ));
          EXPECT_GAIN_HOLD:
          if (gain_known && now > item.first && gain !== gain_before)
            fail_once(item, $sformatf(
                      "cycle %0d: amp_gain moved from %0d to %0d", now, gain_before, gain));
          EXPECT_GAIN_NO_RISE:
          if (gain_known && now > item.first && gain > gain_before)
            fail_once(item, $sformatf(
                      "cycle %0d: amp_gain rose from %0d to %0d", now, gain_before, gain));
          EXPECT_GAIN_RISE_STEP:
          if (gain_known && now > item.first && gain > gain_before &&
              gain - gain_before > item.value)
            fail_once(item, $sformatf(
                      "cycle %0d: amp_gain rose from %0d to %0d, more than %0d codes",
                      now,
                      gain_before,
                      gain,
                      item.value
                      ));
          EXPECT_NO_CLIP:
          if (clipped != 0)
            fail_once(item, $sformatf("cycle %0d: %0d amplifier samples clipped", now, clipped));
          default: ;
        endcase
        if (!(item.kind inside {EXPECT_HOLD_LLR, EXPECT_HOLD_REC, EXPECT_UPSET}))
          checked[item.line]++;
      end
      gain_before = gain;
      gain_known  = !$isunknown(gain);
    endfunction

    // A range the run never reached checks nothing, which fails
    function void finish();
      foreach (items[i])
      if (!(items[i].kind inside {EXPECT_HOLD_LLR, EXPECT_HOLD_REC, EXPECT_UPSET}) &&
          checked[items[i].line] != items[i].last - items[i].first + 1)
        tb_fail($sformatf(
                "expect.txt line %0d: checked in %0d of %0d cycles",
                items[i].line,
                checked[items[i].line],
                items[i].last - items[i].first + 1
                ));
    endfunction
  endclass

endpackage
