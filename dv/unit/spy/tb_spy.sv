module tb_spy;

  timeunit 1ns; timeprecision 1ps;

  import gct_pkg::*;

  localparam int unsigned OutPageW = $clog2(OutPages);
  localparam int unsigned OutAddrW = $clog2(OutPages * OutWords);
  localparam int unsigned RecordCycle = 729;
  localparam int unsigned FormatFirst = 721;
  localparam int unsigned FormatLast = 824;
  localparam int unsigned FormatBand = 792;
  localparam int unsigned LateWritesMax = 4;
  localparam int unsigned EarlyCycle = 88;
  localparam int unsigned LateCycle = 720;
  localparam int unsigned SegBody = SpySegmentWords - 1;
  localparam int unsigned FullRaw = SlotCycles * (1 + NumLinks) + 2 * NumLinks;
  localparam int unsigned PriorityMargin = 8;
  localparam int unsigned StatusSlack = 16;
  localparam longint FirstSlotCycle = 40;
  localparam int unsigned NumRandomSlots = 160;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned ResetSettle = 8;

  typedef enum int {
    MODE_QUIET,
    MODE_SPARSE,
    MODE_FULL,
    MODE_EXACT
  } mode_e;

  class spy_event;
    int unsigned                number;
    longint                     t0;
    logic        [    TagW-1:0] tag;
    logic        [NumLinks-1:0] enable;
    logic        [NumLinks-1:0] link_err;
    stub_word_t                 stub        [              SlotCycles] [NumLinks];
    logic        [NumLinks-1:0] stub_valid  [              SlotCycles];
    logic        [    CrcW-1:0] frame       [              SlotCycles] [NumLinks];
    logic        [NumLinks-1:0] frame_valid [              SlotCycles];
    logic        [NumLinks-1:0] frame_kind  [              SlotCycles];
    int unsigned                count;
    bit                         page_drop;
    logic        [  TrackW-1:0] out_word    [                OutWords];
    int                         write_order [                       $];
    int                         write_at    [FormatLast-FormatFirst+1];
    logic        [ReadoutW-1:0] rec         [      ReadoutRecordWords];
    spy_cause_t                 rules;
    logic        [    TagW-1:0] sampled_tag;
    bit                         every_hit;
    bit                         seen;
    bit                         kept_early;
    bit                         late_drop;
  endclass

  typedef struct {
    longint              cycle;
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] data;
  } reg_write_t;

  typedef struct {
    spy_event            ev;
    bit                  raw;
    spy_cause_t          cause;
    logic [ReadoutW-1:0] words[$];
  } record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // dut inputs
  stub_word_t [ NumLinks-1:0]           link_stub;
  logic       [ NumLinks-1:0]           link_stub_valid;
  logic       [ NumLinks-1:0][CrcW-1:0] link_frame;
  logic       [ NumLinks-1:0]           link_frame_valid;
  logic       [ NumLinks-1:0]           link_frame_kind;
  logic       [ NumLinks-1:0]           link_enable;
  spy_cause_t                           spy_select;
  logic       [     TagW-1:0]           spy_tag;
  logic       [SpyEveryW-1:0]           spy_every;
  logic                                 spy_restart;
  win_t                                 win_unpack;
  win_t                                 win_route;
  win_t                                 win_format;
  logic                                 ob_we;
  logic       [ OutAddrW-1:0]           ob_waddr;
  logic       [   TrackW-1:0]           ob_wdata;
  logic       [ OutPageW-1:0]           ob_wpage;
  logic                                 rec_valid;
  logic       [ ReadoutW-1:0]           rec_words        [ReadoutRecordWords];
  logic                                 ro_tready;

  // dut outputs and the spy to readout connection
  logic                                 busy;
  logic       [     EvtW-1:0]           kept_event;
  logic                                 seg_valid;
  logic                                 seg_pop;
  logic       [ ReadoutW-1:0]           seg_data;
  logic                                 seg_last;
  logic                                 seg_end;
  logic                                 seg_done;
  logic                                 sent;
  logic                                 busy_drop;
  logic                                 size_drop;
  logic                                 written;
  logic                                 dropped;
  logic                                 ro_tvalid;
  logic       [ ReadoutW-1:0]           ro_tdata;
  logic                                 ro_tlast;

  gct_spy u_spy (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .link_stub_i       (link_stub),
      .link_stub_valid_i (link_stub_valid),
      .link_frame_i      (link_frame),
      .link_frame_valid_i(link_frame_valid),
      .link_frame_kind_i (link_frame_kind),
      .link_enable_i     (link_enable),
      .select_i          (spy_select),
      .tag_i             (spy_tag),
      .every_i           (spy_every),
      .restart_i         (spy_restart),
      .busy_o            (busy),
      .kept_event_o      (kept_event),
      .win_unpack_i      (win_unpack),
      .win_route_i       (win_route),
      .win_format_i      (win_format),
      .ob_we_i           (ob_we),
      .ob_waddr_i        (ob_waddr),
      .ob_wdata_i        (ob_wdata),
      .ob_wpage_i        (ob_wpage),
      .rec_valid_i       (rec_valid),
      .rec_i             (rec_words),
      .seg_valid_o       (seg_valid),
      .seg_pop_i         (seg_pop),
      .seg_data_o        (seg_data),
      .seg_last_o        (seg_last),
      .seg_end_o         (seg_end),
      .seg_done_i        (seg_done),
      .sent_o            (sent),
      .busy_drop_o       (busy_drop),
      .size_drop_o       (size_drop)
  );

  gct_readout u_readout (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rec_valid_i(rec_valid),
      .rec_i      (rec_words),
      .written_o  (written),
      .dropped_o  (dropped),
      .spy_valid_i(seg_valid),
      .spy_pop_o  (seg_pop),
      .spy_data_i (seg_data),
      .spy_last_i (seg_last),
      .spy_end_i  (seg_end),
      .spy_done_o (seg_done),
      .ro_tvalid_o(ro_tvalid),
      .ro_tready_i(ro_tready),
      .ro_tdata_o (ro_tdata),
      .ro_tlast_o (ro_tlast)
  );

  longint cycle = 0;
  int     errors = 0;
  bit     verbose = $test$plusargs("verbose");

  task automatic fail(string what);
    $display("FAIL %s (cycle %0d)", what, cycle);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // stimulus plan
  spy_event    slot_event      [longint];
  reg_write_t  writes          [$];
  longint      last_slot = 0;
  int unsigned next_number = 0;

  function automatic spy_event new_event(longint slot, mode_e mode, logic [TagW-1:0] tag,
                                         logic [NumLinks-1:0] enable, int unsigned exact = 0);
    spy_event ev = new();
    int unsigned trailer[NumLinks];
    int unsigned extra;
    int unsigned words;
    ev.number = next_number % 256;
    next_number++;
    ev.t0 = FirstSlotCycle + slot * SlotCycles;
    ev.tag = tag;
    ev.enable = enable;
    ev.link_err = '0;
    for (int l = 0; l < NumLinks; l++) begin
      trailer[l] = (mode == MODE_FULL || mode == MODE_EXACT) ? SlotCycles - 1 :
          1 + $urandom_range(SlotCycles - 2);
    end
    for (int c = 0; c < SlotCycles; c++) begin
      ev.stub_valid[c]  = '0;
      ev.frame_valid[c] = '0;
      ev.frame_kind[c]  = '0;
      for (int l = 0; l < NumLinks; l++) begin
        ev.stub[c][l]  = stub_word_t'({$urandom, $urandom});
        ev.frame[c][l] = (c == 0) ? CrcW'({$urandom, tag}) : CrcW'($urandom);
        unique case (mode)
          MODE_QUIET: ev.stub_valid[c][l] = $urandom_range(99) < 2;
          MODE_SPARSE: ev.stub_valid[c][l] = $urandom_range(99) < 15;
          default: ev.stub_valid[c][l] = 1'b1;
        endcase
        if (c == 0) begin
          ev.frame_valid[c][l] = 1'b1;
        end else if (c == trailer[l]) begin
          ev.frame_valid[c][l] = 1'b1;
          ev.frame_kind[c][l]  = 1'b1;
        end else if (mode == MODE_SPARSE) begin
          ev.frame_valid[c][l] = $urandom_range(199) == 0;
          ev.frame_kind[c][l]  = 1'($urandom);
        end
      end
    end
    if (mode == MODE_EXACT) begin
      words = raw_count(ev);
      extra = (exact > words) ? exact - words : 0;
      while (extra > 0) begin
        int c = 1 + $urandom_range(SlotCycles - 3);
        int l = $urandom_range(NumLinks - 1);
        if (!ev.frame_valid[c][l] && ev.enable[l]) begin
          ev.frame_valid[c][l] = 1'b1;
          ev.frame_kind[c][l]  = 1'($urandom);
          extra--;
        end
      end
    end
    ev.page_drop = $urandom_range(99) < 5;
    ev.count = ev.page_drop ? 0 : $urandom_range(MaxTracks);
    for (int w = 0; w < OutWords; w++) begin
      ev.out_word[w] = {$urandom, $urandom, $urandom, $urandom};
    end
    ev.write_order = {};
    if (!ev.page_drop) begin
      for (int w = 0; w <= int'(ev.count); w++) ev.write_order.push_back(w);
      ev.write_order.shuffle();
    end
    set_record(ev, 6'd0);
    schedule_writes(ev);
    slot_event[slot] = ev;
    if (slot > last_slot) last_slot = slot;
    return ev;
  endfunction

  // cycles of the output buffer writes already given to an event
  spy_event write_owner[longint];

  // The words of the event go on free cycles up to the next window start, in the order drawn.
  // In a third of the events the last few are written later, the last one in the latest cycle
  // the formatter can use.
  function automatic void schedule_writes(spy_event ev);
    int unsigned cycles[$];
    int unsigned late[$];
    int unsigned num_late;
    for (int k = 0; k <= int'(FormatLast - FormatFirst); k++) begin
      longint at = ev.t0 + FormatFirst + k;
      if (write_owner.exists(at) && write_owner[at] == ev) write_owner.delete(at);
      ev.write_at[k] = -1;
    end
    for (int k = 0; k <= int'(FormatLast - FormatFirst); k++) begin
      if (write_owner.exists(ev.t0 + FormatFirst + k)) continue;
      if (k <= int'(FormatBand - FormatFirst)) cycles.push_back(k);
      else late.push_back(k);
    end
    num_late = 0;
    if (ev.write_order.size() != 0 && $urandom_range(2) == 0) begin
      num_late = 1 + $urandom_range(LateWritesMax - 1);
      if (num_late > ev.write_order.size()) num_late = ev.write_order.size();
      if (num_late > late.size()) num_late = late.size();
    end
    cycles.shuffle();
    while (cycles.size() > ev.write_order.size() - num_late) void'(cycles.pop_back());
    if (num_late != 0) begin
      int unsigned last = late.pop_back();
      late.shuffle();
      cycles.push_back(last);
      for (int i = 0; i < int'(num_late) - 1; i++) cycles.push_back(late[i]);
    end
    cycles.sort();
    foreach (cycles[i]) begin
      ev.write_at[cycles[i]] = ev.write_order[i];
      write_owner[ev.t0+FormatFirst+cycles[i]] = ev;
    end
  endfunction

  function automatic void set_record(spy_event ev, trunc_flags_t flags);
    readout_head_t head;
    head          = '0;
    head.kind     = ReadoutKindEvent;
    head.tag      = ev.tag;
    head.number   = EvtW'(ev.number);
    head.link_err = ev.link_err;
    head.count    = 8'(ev.count);
    head.flags    = flags;
    ev.rec[0]     = head;
    ev.rec[1]     = {$urandom, $urandom};
    ev.rec[2]     = {$urandom, $urandom};
    ev.rec[3]     = {$urandom, $urandom} & ~64'h1 | 64'(ev.page_drop);
  endfunction

  function automatic int unsigned raw_count(spy_event ev);
    int unsigned n = 0;
    for (int c = 0; c < SlotCycles; c++) begin
      logic [NumLinks-1:0] sv = ev.stub_valid[c] & ev.enable;
      logic [NumLinks-1:0] fv = ev.frame_valid[c] & ev.enable;
      if (sv != '0 || fv != '0) n += 1 + $countones(sv) + $countones(fv);
    end
    return n;
  endfunction

  function automatic void add_write(longint at, logic [ApbAddrW-1:0] addr,
                                    logic [ApbDataW-1:0] data);
    writes.push_back('{cycle: at, addr: addr, data: data});
  endfunction

  function automatic longint slot_cycle(longint slot);
    return FirstSlotCycle + slot * SlotCycles;
  endfunction

  // directed cases, one behavior each, with gaps so that each record drains
  function automatic void plan_directed();
    spy_event ev;
    add_write(slot_cycle(0) - 10, RegSpyTag, 32'h123);
    add_write(slot_cycle(0) - 9, RegSpyCtrl, 32'h1);
    // kept by tag with raw words, then a busy drop
    ev = new_event(0, MODE_SPARSE, 12'h123, '1);
    ev = new_event(1, MODE_QUIET, 12'h123, '1);
    // a size drop one word past the limit, then a record of exactly the limit
    ev = new_event(30, MODE_EXACT, 12'h123, '1, SpyRawMax + 1);
    ev = new_event(31, MODE_EXACT, 12'h123, '1, SpyRawMax);
    ev.page_drop = 1'b0;
    ev.count = MaxTracks;
    ev.write_order = {};
    for (int w = 0; w <= MaxTracks; w++) ev.write_order.push_back(w);
    ev.write_order.shuffle();
    set_record(ev, 6'd0);
    schedule_writes(ev);
    ev = new_event(32, MODE_FULL, 12'h123, '1);
    // every third event, counted from a write
    add_write(slot_cycle(90) - 5, RegSpyEvery, 32'd3);
    add_write(slot_cycle(90) - 4, RegSpyCtrl, 32'h2);
    for (int s = 90; s < 93; s++) ev = new_event(s, MODE_QUIET, 12'h001, '1);
    // link error
    add_write(slot_cycle(110) - 3, RegSpyCtrl, 32'h4);
    ev = new_event(110, MODE_SPARSE, 12'h002, 24'h00FF0F);
    ev.link_err = 24'h000100;
    set_record(ev, 6'd0);
    // truncation, late keeps without raw words, one of them dropped by the page rule
    add_write(slot_cycle(130) - 3, RegSpyCtrl, 32'h8);
    ev = new_event(130, MODE_QUIET, 12'h003, '1);
    set_record(ev, 6'b000100);
    ev = new_event(131, MODE_QUIET, 12'h004, '1);
    ev.page_drop = 1'b1;
    ev.count = 0;
    ev.write_order = {};
    set_record(ev, 6'd0);
    schedule_writes(ev);
    // kept early with a truncation too, then early and late busy drops
    add_write(slot_cycle(140) - 3, RegSpyCtrl, 32'h9);
    ev = new_event(140, MODE_SPARSE, 12'h123, '1);
    set_record(ev, 6'b100000);
    ev = new_event(141, MODE_QUIET, 12'h123, '1);
    set_record(ev, 6'b000001);
    // early busy drop, then a late keep once a short record has left
    ev = new_event(180, MODE_QUIET, 12'h123, 24'h000003);
    ev.page_drop = 1'b0;
    ev.count = 1;
    ev.write_order = {1, 0};
    set_record(ev, 6'd0);
    schedule_writes(ev);
    ev = new_event(181, MODE_QUIET, 12'h123, '1);
    set_record(ev, 6'b010000);
    // writes completing in cycle 0 of an event take effect after it
    add_write(slot_cycle(200), RegSpyCtrl, 32'h0);
    ev = new_event(200, MODE_QUIET, 12'h123, 24'h000001);
    add_write(slot_cycle(220) - 20, RegSpyCtrl, 32'h2);
    add_write(slot_cycle(220) - 19, RegSpyEvery, 32'd2);
    ev = new_event(220, MODE_QUIET, 12'h005, 24'h000001);
    add_write(slot_cycle(221), RegSpyEvery, 32'd2);
    ev = new_event(221, MODE_QUIET, 12'h005, 24'h000001);
    ev = new_event(240, MODE_QUIET, 12'h005, 24'h000001);
    ev = new_event(241, MODE_QUIET, 12'h005, 24'h000001);
    // every event, against a full event taken while the next one arrives
    add_write(slot_cycle(270) - 30, RegSpyEvery, 32'd1);
    ev = new_event(270, MODE_FULL, 12'h006, '1);
    ev = new_event(271, MODE_FULL, 12'h007, '1);
  endfunction

  function automatic void plan_random(longint first);
    spy_event ev;
    longint   slot = first;
    for (int k = 0; k < NumRandomSlots; k++) begin
      int unsigned pick = $urandom_range(99);
      mode_e mode;
      logic [NumLinks-1:0] enable;
      if ($urandom_range(99) < 8) begin
        add_write(slot_cycle(slot) + $urandom_range(2) - 1, RegSpyCtrl, 32'($urandom_range(15)));
      end
      if ($urandom_range(99) < 5) begin
        add_write(slot_cycle(slot) + $urandom_range(2) - 1, RegSpyEvery, 32'($urandom_range(4)));
      end
      if ($urandom_range(99) < 3) begin
        add_write(slot_cycle(slot) + $urandom_range(2) - 1, RegSpyTag, 32'($urandom_range(3)));
      end
      if (pick < 25) begin
        slot++;
        continue;
      end
      mode = pick < 55 ? MODE_QUIET : pick < 85 ? MODE_SPARSE : pick < 93 ? MODE_FULL : MODE_EXACT;
      // an exact size needs the framing slots of every link
      enable = (mode != MODE_EXACT && $urandom_range(9) == 0) ? NumLinks'({$urandom}) : '1;
      ev = new_event(slot, mode, TagW'($urandom_range(3)), enable,
                     SpyRawMax - 8 + $urandom_range(16));
      if ($urandom_range(99) < 10) ev.link_err = NumLinks'(1) << $urandom_range(NumLinks - 1);
      set_record(ev, ($urandom_range(99) < 15) ? trunc_flags_t'(6'(1) << $urandom_range(5
                 )) : trunc_flags_t'(6'd0));
      slot++;
    end
  endfunction

  // register model, with the values seen by the event that starts in a cycle
  spy_cause_t                  reg_select = '0;
  logic        [     TagW-1:0] reg_tag = '0;
  logic        [SpyEveryW-1:0] reg_every = '0;
  logic                        restart_pending = 1'b0;
  int unsigned                 every_count = 0;

  // buffer model
  bit                          model_busy = 1'b0;
  longint                      status_slack_until = 0;
  record_t                     expected               [$];
  int                          exp_busy_drops = 0;
  int                          exp_size_drops = 0;
  int                          dut_busy_drops = 0;
  int                          dut_size_drops = 0;
  int                          dut_sent = 0;
  int                          records_checked = 0;
  int                          segments_checked = 0;
  int                          kept_raw = 0;
  int                          kept_late = 0;
  bit                          late_drop_due          [longint];

  function automatic spy_cause_t early_cause(spy_event ev);
    spy_cause_t cause = '0;
    cause.tag        = ev.rules.tag && ev.tag == ev.sampled_tag;
    cause.every      = ev.every_hit;
    cause.link_error = ev.rules.link_error && ev.link_err != '0;
    return cause;
  endfunction

  function automatic bit late_hit(spy_event ev);
    readout_head_t head = readout_head_t'(ev.rec[0]);
    return ev.rules.truncation && (head.flags != '0 || ev.page_drop);
  endfunction

  function automatic void keep(spy_event ev, bit raw);
    record_t r;
    r.ev = ev;
    r.raw = raw;
    r.cause = early_cause(ev);
    r.cause.truncation = late_hit(ev);
    r.words = {};
    if (raw) begin
      for (int c = 0; c < SlotCycles; c++) begin
        logic [NumLinks-1:0] sv = ev.stub_valid[c] & ev.enable;
        logic [NumLinks-1:0] fv = ev.frame_valid[c] & ev.enable;
        if (sv == '0 && fv == '0) continue;
        r.words.push_back({7'(c), 9'd0, fv, sv});
        for (int l = 0; l < NumLinks; l++) if (sv[l]) r.words.push_back(ev.stub[c][l]);
        for (int l = 0; l < NumLinks; l++) begin
          if (fv[l]) r.words.push_back({31'd0, ev.frame_kind[c][l], ev.frame[c][l]});
        end
      end
    end
    if (!ev.page_drop) begin
      for (int w = 0; w <= int'(ev.count); w++) begin
        r.words.push_back(ev.out_word[w][TrackW-1-:ReadoutW]);
        r.words.push_back(ev.out_word[w][ReadoutW-1:0]);
      end
    end
    for (int w = 0; w < ReadoutRecordWords; w++) r.words.push_back(ev.rec[w]);
    expected.push_back(r);
    model_busy = 1'b1;
    if (verbose) begin
      $display("%0d keep event %0d raw %0b words %0d", cycle, ev.number, raw, r.words.size());
    end
  endfunction

  // decisions of one cycle, before the stream output of that cycle is seen
  task automatic decide();
    spy_event ev;
    spy_cause_t cause;
    bit exp_busy = 1'b0;
    bit exp_size = 1'b0;

    // cycle 0 sampling, then the writes that complete in this cycle
    if (slot_event.exists(
            (cycle - FirstSlotCycle) / SlotCycles
        ) && (cycle - FirstSlotCycle) % SlotCycles == 0 && cycle >= FirstSlotCycle) begin
      ev = slot_event[(cycle-FirstSlotCycle)/SlotCycles];
      ev.rules = reg_select;
      ev.sampled_tag = reg_tag;
      if (restart_pending) every_count = 0;
      restart_pending = 1'b0;
      every_count = (every_count < 65535) ? every_count + 1 : every_count;
      ev.every_hit = reg_select.every && reg_every != 0 && every_count == reg_every;
      if (ev.every_hit) every_count = 0;
      ev.seen = 1'b0;
    end
    foreach (writes[i]) begin
      if (writes[i].cycle == cycle) begin
        unique case (writes[i].addr)
          RegSpyCtrl: reg_select = spy_cause_t'(writes[i].data[3:0]);
          RegSpyTag: reg_tag = writes[i].data[TagW-1:0];
          RegSpyEvery: begin
            reg_every = writes[i].data[SpyEveryW-1:0];
            restart_pending = 1'b1;
          end
          default: ;
        endcase
      end
    end

    // early decision
    if (cycle >= FirstSlotCycle + EarlyCycle
        && (cycle - FirstSlotCycle - EarlyCycle) % SlotCycles == 0
        && slot_event.exists(
            (cycle - FirstSlotCycle - EarlyCycle) / SlotCycles
        )) begin
      ev = slot_event[(cycle-FirstSlotCycle-EarlyCycle)/SlotCycles];
      cause = early_cause(ev);
      ev.seen |= model_busy;
      if (cause != '0) begin
        if (!ev.seen && raw_count(ev) <= SpyRawMax) begin
          keep(ev, 1'b1);
          ev.kept_early = 1'b1;
          kept_raw++;
        end else if (!ev.seen) begin
          exp_size = 1'b1;
        end else begin
          exp_busy = 1'b1;
        end
      end
      if (busy_drop !== exp_busy || size_drop !== exp_size) begin
        fail($sformatf(
             "early decision of event %0d: drops busy %b size %b, expected %b %b",
             ev.number,
             busy_drop,
             size_drop,
             exp_busy,
             exp_size
             ));
      end
      exp_busy_drops += exp_busy;
      exp_size_drops += exp_size;
    end

    // late decision
    if (cycle >= FirstSlotCycle + LateCycle
        && (cycle - FirstSlotCycle - LateCycle) % SlotCycles == 0
        && slot_event.exists(
            (cycle - FirstSlotCycle - LateCycle) / SlotCycles
        )) begin
      ev = slot_event[(cycle-FirstSlotCycle-LateCycle)/SlotCycles];
      ev.late_drop = 1'b0;
      if (late_hit(ev) && !ev.kept_early) begin
        if (!model_busy) begin
          keep(ev, 1'b0);
          kept_late++;
          status_slack_until = cycle + StatusSlack;
        end else begin
          ev.late_drop = 1'b1;
          exp_busy_drops++;
        end
      end
      late_drop_due[ev.t0+RecordCycle] = ev.late_drop;
    end

    // the late result is seen when the readout record is written
    if (late_drop_due.exists(cycle)) begin
      if (busy_drop !== late_drop_due[cycle] || size_drop !== 1'b0) begin
        fail($sformatf(
             "late decision: drops busy %b size %b, expected %b 0",
             busy_drop,
             size_drop,
             late_drop_due[cycle]
             ));
      end
      late_drop_due.delete(cycle);
    end else if (!(cycle >= FirstSlotCycle + EarlyCycle
                   && (cycle - FirstSlotCycle - EarlyCycle) % SlotCycles == 0)
                 && (busy_drop || size_drop)) begin
      fail("drop strobe outside a decision");
    end

    // busy in any cycle from 0 to the early decision
    foreach (slot_event[s]) begin
      if (cycle >= slot_event[s].t0 && cycle <= slot_event[s].t0 + EarlyCycle) begin
        slot_event[s].seen |= model_busy;
      end
    end

    dut_busy_drops += busy_drop;
    dut_size_drops += size_drop;
  endtask

  // stream checks
  logic   [ReadoutW-1:0] packet            [$];
  bit                    in_packet = 1'b0;
  bit                    packet_spy = 1'b0;
  logic   [ReadoutW-1:0] rec_expected      [$];
  longint                rec_pending       [$];
  int                    seg_offset = 0;
  int                    seg_number = 0;
  bit                    stalled = 1'b0;
  logic   [ReadoutW-1:0] stalled_data;
  logic                  stalled_last;
  bit                    presented = 1'b0;

  task automatic check_segment();
    spy_head_t head;
    record_t r;
    int unsigned body;
    int unsigned total;
    head = spy_head_t'(packet[0]);
    if (expected.size() == 0) begin
      fail("spy segment with no record kept");
      return;
    end
    r = expected[0];
    total = r.words.size();
    body = packet.size() - 1;
    if (head.kind != ReadoutKindSpy || head.tag != r.ev.tag || head.number != EvtW'(r.ev.number)
        || head.segment != 6'(seg_number) || head.raw != r.raw || head.cause != r.cause
        || head.count != 7'(r.ev.count) || head.tracks != !r.ev.page_drop
        || head.raw_words != (r.raw ? SpyRawCountW'(raw_count(
            r.ev
        )) : '0) || head.spare != '0) begin
      fail($sformatf("segment word %h of event %0d segment %0d", packet[0], r.ev.number, seg_number
           ));
    end
    if (body != ((total - seg_offset > SegBody) ? SegBody : total - seg_offset)) begin
      fail($sformatf("segment %0d of event %0d has %0d words", seg_number, r.ev.number, body));
    end
    if (head.last != (seg_offset + body >= total)) fail("last segment bit");
    for (int w = 0; w < int'(body) && seg_offset + w < int'(total); w++) begin
      if (packet[w+1] !== r.words[seg_offset+w]) begin
        fail($sformatf(
             "event %0d record word %0d is %h, expected %h",
             r.ev.number,
             seg_offset + w,
             packet[w+1],
             r.words[seg_offset+w]
             ));
        break;
      end
    end
    if (verbose)
      $display("%0d segment %0d of event %0d, %0d words", cycle, seg_number, r.ev.number, body);
    seg_offset += body;
    seg_number++;
    segments_checked++;
    if (seg_offset >= int'(total)) begin
      expected.pop_front();
      seg_offset = 0;
      seg_number = 0;
      records_checked++;
      model_busy = 1'b0;
    end
  endtask

  task automatic observe();
    // hold while stalled
    if (stalled && (!ro_tvalid || ro_tdata !== stalled_data || ro_tlast !== stalled_last)) begin
      fail("stream word changed while stalled");
    end
    stalled = ro_tvalid && !ro_tready;
    stalled_data = ro_tdata;
    stalled_last = ro_tlast;

    if (in_packet && packet_spy && !ro_tvalid && ro_tready) fail("gap inside a spy segment");

    // a packet starts: a complete readout record goes ahead of a spy segment
    if (ro_tvalid && !in_packet && !presented) begin
      presented = 1'b1;
      if (ro_tdata[63:60] == ReadoutKindSpy && rec_pending.size() != 0
          && rec_pending[0] + PriorityMargin <= cycle) begin
        fail("spy segment sent ahead of a complete readout record");
      end
    end

    if (verbose && ro_tvalid && ro_tready)
      $display("%0d word %h last %b", cycle, ro_tdata, ro_tlast);
    if (ro_tvalid && ro_tready) begin
      if (!in_packet) begin
        in_packet  = 1'b1;
        packet_spy = ro_tdata[63:60] == ReadoutKindSpy;
        packet     = {};
        if (!packet_spy && rec_pending.size() != 0) void'(rec_pending.pop_front());
      end
      packet.push_back(ro_tdata);
      if (packet_spy && packet.size() > SpySegmentWords) fail("segment longer than 64 words");
      if (ro_tlast) begin
        in_packet = 1'b0;
        presented = 1'b0;
        if (packet_spy) begin
          check_segment();
        end else begin
          if (packet.size() != ReadoutRecordWords) fail("readout record length");
          for (int w = 0; w < int'(packet.size()) && w < ReadoutRecordWords; w++) begin
            if (rec_expected.size() == 0 || packet[w] !== rec_expected[0]) begin
              fail("readout record word");
            end
            if (rec_expected.size() != 0) void'(rec_expected.pop_front());
          end
        end
      end
    end
    dut_sent += sent;
  endtask

  // backpressure phases
  int unsigned ready_mode = 0;
  longint      directed_end = 0;
  longint      ready_until = 0;

  function automatic logic next_ready();
    if (cycle < directed_end) return 1'b1;
    if (cycle >= ready_until) begin
      ready_mode  = $urandom_range(4);
      ready_until = cycle + 200 + $urandom_range(1500);
    end
    unique case (ready_mode)
      0, 1: return 1'b1;
      2: return $urandom_range(1) == 0;
      3: return $urandom_range(9) == 0;
      default: return 1'b0;
    endcase
  endfunction

  // input drive for the cycle
  logic [ApbDataW-1:0] dut_regs_select = '0;

  task automatic drive();
    longint   slot = (cycle - FirstSlotCycle) / SlotCycles;
    longint   phase = (cycle - FirstSlotCycle) % SlotCycles;
    spy_event ev;

    link_stub_valid  = '0;
    link_frame_valid = '0;
    link_frame_kind  = '0;
    win_unpack       = '0;
    win_route        = '0;
    win_format       = '0;
    ob_we            = 1'b0;
    rec_valid        = 1'b0;

    // links, with noise in empty slots
    for (int l = 0; l < NumLinks; l++) begin
      link_stub[l]  = stub_word_t'({$urandom, $urandom});
      link_frame[l] = $urandom;
    end
    if (cycle >= FirstSlotCycle && slot_event.exists(slot)) begin
      ev = slot_event[slot];
      for (int l = 0; l < NumLinks; l++) begin
        link_stub[l]  = ev.stub[phase][l];
        link_frame[l] = ev.frame[phase][l];
      end
      link_stub_valid  = ev.stub_valid[phase];
      link_frame_valid = ev.frame_valid[phase];
      link_frame_kind  = ev.frame_kind[phase];
      link_enable      = ev.enable;
    end else begin
      for (int l = 0; l < NumLinks; l++) begin
        link_stub_valid[l]  = $urandom_range(19) == 0;
        link_frame_valid[l] = $urandom_range(49) == 0;
        link_frame_kind[l]  = 1'($urandom);
      end
    end

    // strobes of the events
    foreach (slot_event[s]) begin
      ev = slot_event[s];
      if (cycle == ev.t0 + WinUnpack) begin
        win_unpack.start = 1'b1;
        win_unpack.desc = '{
            valid: 1'b1,
            number: EvtW'(ev.number),
            tag: ev.tag,
            bank: 1'b0,
            spy: 1'b0,
            link_err: '0
        };
      end
      if (cycle == ev.t0 + EarlyCycle) begin
        win_route.start = 1'b1;
        win_route.desc = '{
            valid: 1'b1,
            number: EvtW'(ev.number),
            tag: ev.tag,
            bank: 1'b0,
            spy: 1'b0,
            link_err: ev.link_err
        };
      end
      if (cycle == ev.t0 + LateCycle) begin
        win_format.start = 1'b1;
        win_format.desc = '{
            valid: 1'b1,
            number: EvtW'(ev.number),
            tag: ev.tag,
            bank: 1'b0,
            spy: 1'b0,
            link_err: ev.link_err
        };
      end
      if (cycle == ev.t0 + RecordCycle) begin
        rec_valid = 1'b1;
        rec_words = ev.rec;
      end
      if (cycle >= ev.t0 + FormatFirst && cycle <= ev.t0 + FormatLast) begin
        int unsigned page = ev.number % OutPages;
        int k = int'(cycle - ev.t0 - FormatFirst);
        // the words of the event, with writes to other pages in between but none to the pages
        // of the events before and after it, whose windows overlap this one
        if (ev.write_at[k] >= 0) begin
          int w = ev.write_at[k];
          ob_we    = 1'b1;
          ob_wpage = OutPageW'(page);
          ob_waddr = OutAddrW'(page * OutWords + w);
          ob_wdata = ev.out_word[w];
        end else if (!ob_we && !write_owner.exists(cycle) && $urandom_range(3) == 0) begin
          int unsigned other = (page + 2 + $urandom_range(OutPages - 4)) % OutPages;
          int w = $urandom_range(MaxTracks);
          ob_we    = 1'b1;
          ob_wpage = OutPageW'(other);
          ob_waddr = OutAddrW'(other * OutWords + w);
          ob_wdata = {$urandom, $urandom, $urandom, $urandom};
        end
      end
    end

    ro_tready = next_ready();
  endtask

  // register outputs as the control block drives them, one cycle after the write completes
  spy_cause_t                 drive_select = '0;
  logic       [     TagW-1:0] drive_tag = '0;
  logic       [SpyEveryW-1:0] drive_every = '0;

  task automatic drive_registers();
    spy_restart = 1'b0;
    foreach (writes[i]) begin
      if (writes[i].cycle == cycle - 1) begin
        unique case (writes[i].addr)
          RegSpyCtrl: drive_select = spy_cause_t'(writes[i].data[3:0]);
          RegSpyTag: drive_tag = writes[i].data[TagW-1:0];
          RegSpyEvery: begin
            drive_every = writes[i].data[SpyEveryW-1:0];
            spy_restart = 1'b1;
          end
          default: ;
        endcase
      end
    end
    spy_select = drive_select;
    spy_tag    = drive_tag;
    spy_every  = drive_every;
  endtask

  // a reset in mid-traffic loses the events in flight and every kept record, and the
  // registers return to 0 with the control block
  longint reset_at = -1;

  task automatic reset_model();
    longint first_after = reset_at + ResetCycles + ResetSettle;
    longint gone[$];
    foreach (slot_event[s]) begin
      if (slot_event[s].t0 + RecordCycle >= reset_at && slot_event[s].t0 < first_after) begin
        gone.push_back(s);
      end
    end
    foreach (gone[i]) slot_event.delete(gone[i]);
    foreach (writes[i]) begin
      if (writes[i].cycle >= reset_at && writes[i].cycle < first_after) writes[i].cycle = -10;
    end
    reg_select = '0;
    reg_tag = '0;
    reg_every = '0;
    drive_select = '0;
    drive_tag = '0;
    drive_every = '0;
    restart_pending = 1'b0;
    every_count = 0;
    model_busy = 1'b0;
    expected.delete();
    rec_expected.delete();
    rec_pending.delete();
    late_drop_due.delete();
    in_packet = 1'b0;
    presented = 1'b0;
    stalled = 1'b0;
    seg_offset = 0;
    seg_number = 0;
    status_slack_until = 0;
    add_write(first_after, RegSpyTag, 32'($urandom_range(3)));
    add_write(first_after, RegSpyCtrl, 32'hF);
    if (verbose) $display("%0d reset, %0d events lost", cycle, gone.size());
  endtask

  initial begin
    longint end_cycle;
    bit busy_before;
    link_enable = '1;
    spy_select = '0;
    spy_tag = '0;
    spy_every = '0;
    spy_restart = 1'b0;
    win_unpack = '0;
    win_route = '0;
    win_format = '0;
    ob_we = 1'b0;
    ob_waddr = '0;
    ob_wdata = '0;
    ob_wpage = '0;
    rec_valid = 1'b0;
    for (int w = 0; w < ReadoutRecordWords; w++) rec_words[w] = '0;
    ro_tready = 1'b0;
    link_stub = '0;
    link_stub_valid = '0;
    link_frame = '0;
    link_frame_valid = '0;
    link_frame_kind = '0;

    plan_directed();
    directed_end = slot_cycle(last_slot + 40);
    plan_random(last_slot + 40);
    reset_at  = directed_end + SlotCycles * 60 + $urandom_range(SlotCycles * 20);
    end_cycle = slot_cycle(last_slot) + LatencyCycles;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      if (cycle == reset_at) begin
        rst_n = 1'b0;
        reset_model();
      end else if (cycle == reset_at + ResetCycles) begin
        rst_n = 1'b1;
      end
      busy_before = model_busy;
      drive_registers();
      drive();
      #0.25;
      decide();
      if (written) begin
        rec_pending.push_back(cycle);
        for (int w = 0; w < ReadoutRecordWords; w++) rec_expected.push_back(rec_words[w]);
      end
      if (cycle > status_slack_until && busy !== busy_before) begin
        fail($sformatf("busy status %b, expected %b", busy, busy_before));
      end
      if (busy && cycle > status_slack_until && expected.size() != 0
          && kept_event !== EvtW'(expected[0].ev.number)) begin
        fail("kept event number in the status");
      end
      observe();
      cycle++;
      if (cycle > end_cycle && expected.size() == 0 && !ro_tvalid) break;
      if (cycle > end_cycle + 40000) begin
        fail($sformatf("%0d records still expected", expected.size()));
        break;
      end
    end

    if (in_packet) fail("packet open at the end");
    if (rec_expected.size() != 0) fail("readout records missing");
    if (dut_busy_drops != exp_busy_drops) fail("busy drop count");
    if (dut_size_drops != exp_size_drops) fail("size drop count");
    if (dut_sent != records_checked) fail("sent count");
    if (kept_raw == 0 || kept_late == 0 || exp_busy_drops == 0 || exp_size_drops == 0) begin
      fail($sformatf(
           "a rule was never exercised: %0d raw, %0d late, %0d busy, %0d size drops",
           kept_raw,
           kept_late,
           exp_busy_drops,
           exp_size_drops
           ));
    end
    if (errors != 0) $fatal(1, "tb_spy failed");
    $display(
        "PASS tb_spy, %0d records (%0d with raw words, %0d late), %0d segments, %0d busy drops, %0d size drops",
        records_checked, kept_raw, kept_late, segments_checked, exp_busy_drops, exp_size_drops);
    $finish;
  end

endmodule
