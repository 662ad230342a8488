package gct_spy_model_pkg;

  import gct_pkg::*;
  import gct_model_pkg::*;

  localparam int unsigned SpyBufferWords = 2048;
  localparam int unsigned SpyRawLimit = 1914;
  localparam int unsigned SpySegmentWords = 63;
  localparam int unsigned SpyPacketWords = SpySegmentWords + 1;
  localparam int unsigned SpyEarlyCycle = 88;
  localparam int unsigned SpyLateCycle = 720;
  localparam int unsigned SpyEveryW = 16;
  localparam int unsigned SpyEveryMax = (1 << SpyEveryW) - 1;
  localparam int unsigned SpyEarlySlotCycle = SpyEarlyCycle - SlotCycles;
  localparam int unsigned SpyRawCountW = 12;
  localparam logic [3:0] ReadoutKindSpy = 4'h2;

  // rule bits of SPY_CTRL and of the segment word
  localparam int unsigned SpyRuleTag = 0;
  localparam int unsigned SpyRuleEvery = 1;
  localparam int unsigned SpyRuleLinkError = 2;
  localparam int unsigned SpyRuleTruncation = 3;
  localparam int unsigned SpyRules = 4;

  typedef struct packed {
    logic [3:0]              kind;
    logic [TagW-1:0]         tag;
    logic [EvtW-1:0]         number;
    logic [5:0]              segment;
    logic                    last;
    logic                    raw;
    logic [SpyRules-1:0]     rules;
    logic [6:0]              tracks;
    logic [SpyRawCountW-1:0] raw_words;
    logic                    track_section;
    logic [7:0]              spare;
  } spy_segment_head_t;

  typedef struct packed {
    logic [CycleW-1:0]   cycle;
    logic [8:0]          spare;
    logic [NumLinks-1:0] frame_valid;
    logic [NumLinks-1:0] stub_valid;
  } spy_map_word_t;

  typedef logic [NumLinks-1:0] spy_enables_t[SlotCycles];

  // raw section of one slot, in closed form from what the links carried in the cycles that
  // LINK_EN enabled them
  function automatic void spy_raw_section(slot_in in, spy_enables_t enables,
                                          output bit [ReadoutW-1:0] words[$]);
    words = {};
    for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
      spy_map_word_t map;
      map = '0;
      map.cycle = CycleW'(cycle);
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (!enables[cycle][link]) continue;
        map.stub_valid[link]  = in.stub_valid[link][cycle];
        map.frame_valid[link] = in.frame_valid[link][cycle];
      end
      if (map.stub_valid == '0 && map.frame_valid == '0) continue;
      words.push_back(map);
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (map.stub_valid[link]) words.push_back(in.stub[link][cycle]);
      end
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (map.frame_valid[link])
          words.push_back({31'b0, in.frame_kind[link][cycle], in.frame[link][cycle]});
      end
    end
  endfunction

  // readout record of an event, with the page drop applied
  function automatic void spy_readout_record(slot_out out, bit page_drop,
                                             output bit [ReadoutW-1:0] words[ReadoutRecordWords]);
    readout_head_t   head;
    readout_counts_t counts;
    foreach (words[index]) words[index] = out.record[index];
    if (!page_drop) return;
    head = words[0];
    head.count = '0;
    head.flags.output_cap = 1'b0;
    words[0] = head;
    counts = {words[1], words[2], words[3]};
    counts.region_cap = '0;
    counts.overflow = '0;
    counts.page_drop = 1'b1;
    {words[1], words[2], words[3]} = counts;
  endfunction

  // one valid event as spy capture sees it
  class spy_event;
    bit [EvtW-1:0] number;
    bit [TagW-1:0] tag;
    longint unsigned start;
    bit [SpyRules-1:0] enabled;
    bit [SpyEveryW-1:0] every;
    bit [SpyRules-1:0] rules;
    bit early_done;
    bit late_done;
    bit page_drop;
    bit kept;
    bit raw;
    bit busy_drop;
    bit size_drop;
    bit late_busy_drop;
    bit sent;
    longint unsigned kept_at;
    longint unsigned sent_at;
    int unsigned raw_count;
    int unsigned tracks;
    bit [ReadoutW-1:0] raw_words[$];
    bit [ReadoutW-1:0] words[$];
    slot_out out;

    function bit selected_early();
      return rules[SpyRuleTag] || rules[SpyRuleEvery] || rules[SpyRuleLinkError];
    endfunction

    function int unsigned segments();
      return (words.size() + SpySegmentWords - 1) / SpySegmentWords;
    endfunction

    function int unsigned stream_words();
      return words.size() + segments();
    endfunction

    // track section as word positions of the record
    function int unsigned track_first();
      return raw ? raw_count : 0;
    endfunction

    function int unsigned track_words();
      return page_drop ? 0 : 2 * out.words.size();
    endfunction

    // such a segment is not started before the formatter has written the whole track section
    function bit segment_holds_tracks(int unsigned segment);
      int unsigned first;
      first = segment * SpySegmentWords;
      return track_words() != 0 && first < track_first() + track_words() &&
          first + SpySegmentWords > track_first();
    endfunction

    function bit [ReadoutW-1:0] segment_head(int unsigned segment);
      spy_segment_head_t head;
      head = '0;
      head.kind = ReadoutKindSpy;
      head.tag = tag;
      head.number = number;
      head.segment = 6'(segment);
      head.last = segment == segments() - 1;
      head.raw = raw;
      head.rules = rules;
      head.tracks = 7'(tracks);
      head.raw_words = SpyRawCountW'(raw ? raw_count : 0);
      head.track_section = !page_drop;
      return head;
    endfunction

    // word of the record at a position of its stream, segment words included
    function bit [ReadoutW-1:0] stream_word(int unsigned position, output bit last);
      int unsigned segment;
      int unsigned offset;
      int unsigned length;
      segment = position / SpyPacketWords;
      offset = position % SpyPacketWords;
      length = words.size() - segment * SpySegmentWords;
      if (length > SpySegmentWords) length = SpySegmentWords;
      last = offset == length;
      if (offset == 0) return segment_head(segment);
      return words[segment*SpySegmentWords+offset-1];
    endfunction
  endclass

  // Decisions that depend on when the buffer becomes free take the acceptance cycle of the last
  // word of the held record as an input, because the readout stream's timing is stimulus.
  class gct_spy_model;
    // several short records can start and end within the 89 cycles of one early decision
    localparam int unsigned KeptHistory = 8;

    bit [SpyRules-1:0] ctrl;
    bit [TagW-1:0] spy_tag;
    bit [SpyEveryW-1:0] every;
    int unsigned every_seen;

    spy_event held;
    int unsigned position;
    spy_event kept_list[$];
    spy_event log[$];
    int unsigned sent;
    int unsigned busy_drops;
    int unsigned size_drops;

    function new();
      reset();
    endfunction

    function void reset();
      ctrl = '0;
      spy_tag = '0;
      every = '0;
      every_seen = 0;
      held = null;
      position = 0;
      kept_list.delete();
      log.delete();
      sent = 0;
      busy_drops = 0;
      size_drops = 0;
    endfunction

    // register writes, in effect from the next cycle
    function void set_ctrl(bit [31:0] value);
      ctrl = value[SpyRules-1:0];
    endfunction

    function void set_tag(bit [31:0] value);
      spy_tag = value[TagW-1:0];
    endfunction

    function void set_every(bit [31:0] value);
      every = value[SpyEveryW-1:0];
      every_seen = 0;
    endfunction

    // busy in any cycle of [from, to]
    function bit busy_between(longint unsigned from, longint unsigned to);
      foreach (kept_list[index]) begin
        spy_event item;
        item = kept_list[index];
        if (item.kept_at <= to && (!item.sent || item.sent_at >= from)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // SPY_STATUS in one cycle, from the history of kept records
    function bit [31:0] status(longint unsigned at);
      bit [31:0] value;
      value = '0;
      foreach (kept_list[index]) begin
        spy_event item;
        item = kept_list[index];
        if (item.kept_at <= at && (!item.sent || item.sent_at >= at)) begin
          value[0] = 1'b1;
          value[15:8] = item.number;
        end
      end
      return value;
    endfunction

    // A late keep shows from the cycle after the readout record write, which falls before the
    // next early decision, so status reads in that span are not judged.
    function bit status_settled(longint unsigned at);
      foreach (kept_list[index]) begin
        spy_event item;
        item = kept_list[index];
        if (!item.raw && at >= item.kept_at && at <= item.kept_at + SpyEarlySlotCycle + 1)
          return 1'b0;
      end
      return 1'b1;
    endfunction

    function void keep(spy_event item, longint unsigned at, bit raw);
      item.kept = 1'b1;
      item.raw = raw;
      item.kept_at = at;
      held = item;
      position = 0;
      kept_list.push_back(item);
      while (kept_list.size() > KeptHistory) void'(kept_list.pop_front());
    endfunction

    // cycle 0, the registers go into the descriptor
    function spy_event start(bit [EvtW-1:0] number, bit [TagW-1:0] tag, longint unsigned at);
      spy_event item;
      bit stopped;
      item = new();
      item.number = number;
      item.tag = tag;
      item.start = at;
      item.enabled = ctrl;
      item.every = every;
      item.rules[SpyRuleTag] = ctrl[SpyRuleTag] && tag == spy_tag;
      // an event after the 65,535th is never the Nth
      stopped = every_seen == SpyEveryMax;
      if (!stopped) every_seen++;
      if (ctrl[SpyRuleEvery] && every != 0 && !stopped && every_seen == every) begin
        item.rules[SpyRuleEvery] = 1'b1;
        every_seen = 0;
      end
      log.push_back(item);
      return item;
    endfunction

    // cycle 88
    function void early(spy_event item, slot_in in, spy_enables_t enables, slot_out out,
                        longint unsigned at);
      bit free;
      item.out = out;
      item.early_done = 1'b1;
      item.rules[SpyRuleLinkError] = item.enabled[SpyRuleLinkError] && out.link_err != '0;
      if (!item.selected_early()) return;
      spy_raw_section(in, enables, item.raw_words);
      item.raw_count = item.raw_words.size();
      free = !busy_between(item.start, at);
      if (free && item.raw_count <= SpyRawLimit) begin
        keep(item, at, 1'b1);
      end else if (free) begin
        item.size_drop = 1'b1;
        size_drops++;
      end else begin
        item.busy_drop = 1'b1;
        busy_drops++;
      end
    endfunction

    // cycle 720, after the page decision, the words of a held record are complete from here on
    function void late(spy_event item, bit page_drop, longint unsigned at);
      bit [ReadoutW-1:0] record[ReadoutRecordWords];
      item.late_done = 1'b1;
      item.page_drop = page_drop;
      item.rules[SpyRuleTruncation] = item.enabled[SpyRuleTruncation] &&
          (item.out.flags != '0 || page_drop);
      if (!item.kept && item.rules[SpyRuleTruncation]) begin
        if (busy_between(at, at)) begin
          item.late_busy_drop = 1'b1;
          busy_drops++;
        end else begin
          keep(item, at, 1'b0);
        end
      end
      if (!item.kept) return;

      item.tracks = page_drop ? 0 : item.out.tracks;
      item.words = {};
      if (item.raw) item.words = item.raw_words;
      if (!page_drop) begin
        foreach (item.out.words[index]) begin
          item.words.push_back(item.out.words[index][TrackW-1:ReadoutW]);
          item.words.push_back(item.out.words[index][ReadoutW-1:0]);
        end
      end
      spy_readout_record(item.out, page_drop, record);
      foreach (record[index]) item.words.push_back(record[index]);
    endfunction

    // the held record once its words are known
    function bit ready();
      return held != null && held.late_done;
    endfunction

    function bit next_word(output bit [ReadoutW-1:0] word, output bit last);
      word = '0;
      last = 1'b0;
      if (!ready()) return 1'b0;
      word = held.stream_word(position, last);
      return 1'b1;
    endfunction

    // the next segment of the held record holds track-section words
    function bit waits_for_tracks();
      return ready() && held.segment_holds_tracks(position / SpyPacketWords);
    endfunction

    function bit at_segment_start();
      return position % SpyPacketWords == 0;
    endfunction

    // a word of the held record accepted, returns 1 when it was the last one
    function bit accept(longint unsigned at);
      position++;
      if (position < held.stream_words()) return 1'b0;
      held.sent = 1'b1;
      held.sent_at = at;
      held = null;
      position = 0;
      sent++;
      return 1'b1;
    endfunction
  endclass

endpackage
