`include "gct_assert.svh"

module tb_top;

  import gct_pkg::*;
  import gct_const_pkg::*;
  import tb_pkg::*;
  import gct_spy_model_pkg::*;

  localparam realtime HalfPeriod = 1.111;
  localparam longint unsigned DefaultWatchdog = 400_000;
  localparam int unsigned ResetCycles = 2;
  localparam int unsigned ResetHold = 8;
  localparam int unsigned DrainMargin = 300;

  logic                                   clk_i;
  logic                                   rst_ni;
  stub_word_t      [  NumLinks-1:0]       link_stub;
  logic            [  NumLinks-1:0]       link_stub_valid;
  logic            [  NumLinks-1:0][31:0] link_frame;
  logic            [  NumLinks-1:0]       link_frame_valid;
  logic            [  NumLinks-1:0]       link_frame_kind;
  logic            [  NumLinks-1:0]       driver_busy;
  logic                                   trk_tvalid;
  logic                                   trk_tready;
  logic            [    TrackW-1:0]       trk_tdata;
  logic                                   trk_tlast;
  logic                                   ro_tvalid;
  logic                                   ro_tready;
  logic            [  ReadoutW-1:0]       ro_tdata;
  logic                                   ro_tlast;
  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic            [  ApbAddrW-1:0]       paddr;
  logic            [  ApbDataW-1:0]       pwdata;
  logic            [ApbDataW/8-1:0]       pstrb;
  logic            [           2:0]       pprot;
  logic            [  ApbDataW-1:0]       prdata;
  logic                                   pready;
  logic                                   pslverr;
  logic                                   irq;

  longint unsigned                        cycle;
  longint unsigned                        watchdog = DefaultWatchdog;
  string                                  test_name;
  string                                  dump_path;
  int unsigned                            seed;
  int unsigned                            max_tracks;
  tb_gen                                  gen;

  initial begin
    clk_i = 1'b0;
    forever #HalfPeriod clk_i = ~clk_i;
  end

  // a falling edge before the first clock edge, so asynchronous resets act from time 0
  initial begin
    rst_ni = 1'b1;
    #(HalfPeriod / 2) rst_ni = 1'b0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i) begin
    if (cycle >= watchdog)
      fail($sformatf("watchdog expired at cycle %0d in test %s", cycle, test_name));
  end

  // design under test

  gct_top #(
      .Build(TbBuild)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .link_stub_i(link_stub),
      .link_stub_valid_i(link_stub_valid),
      .link_frame_i(link_frame),
      .link_frame_valid_i(link_frame_valid),
      .link_frame_kind_i(link_frame_kind),
      .trk_tvalid_o(trk_tvalid),
      .trk_tready_i(trk_tready),
      .trk_tdata_o(trk_tdata),
      .trk_tlast_o(trk_tlast),
      .ro_tvalid_o(ro_tvalid),
      .ro_tready_i(ro_tready),
      .ro_tdata_o(ro_tdata),
      .ro_tlast_o(ro_tlast),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq)
  );

  // bus-functional models

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    tb_link_driver #(
        .Link(link)
    ) driver (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .stub_o(link_stub[link]),
        .stub_valid_o(link_stub_valid[link]),
        .frame_o(link_frame[link]),
        .frame_valid_o(link_frame_valid[link]),
        .frame_kind_o(link_frame_kind[link])
    );
    assign driver_busy[link] = driver.busy;
  end

  tb_apb_master apb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .psel_o(psel),
      .penable_o(penable),
      .pwrite_o(pwrite),
      .paddr_o(paddr),
      .pwdata_o(pwdata),
      .pstrb_o(pstrb),
      .pprot_o(pprot),
      .prdata_i(prdata),
      .pready_i(pready),
      .pslverr_i(pslverr)
  );

  tb_stream_sink #(
      .Width(TrackW)
  ) trk_sink (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tvalid_i(trk_tvalid),
      .tdata_i(trk_tdata),
      .tlast_i(trk_tlast),
      .tready_o(trk_tready)
  );

  tb_stream_sink #(
      .Width(ReadoutW)
  ) ro_sink (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tvalid_i(ro_tvalid),
      .tdata_i(ro_tdata),
      .tlast_i(ro_tlast),
      .tready_o(ro_tready)
  );

  tb_track_log trk_log (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tvalid_i(trk_tvalid),
      .tready_i(trk_tready),
      .tdata_i(trk_tdata),
      .tlast_i(trk_tlast)
  );

  tb_scoreboard sb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .link_stub_i(link_stub),
      .link_stub_valid_i(link_stub_valid),
      .link_frame_i(link_frame),
      .link_frame_valid_i(link_frame_valid),
      .link_frame_kind_i(link_frame_kind),
      .trk_tvalid_i(trk_tvalid),
      .trk_tready_i(trk_tready),
      .trk_tdata_i(trk_tdata),
      .trk_tlast_i(trk_tlast),
      .ro_tvalid_i(ro_tvalid),
      .ro_tready_i(ro_tready),
      .ro_tdata_i(ro_tdata),
      .ro_tlast_i(ro_tlast),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .prdata_i(prdata),
      .pready_i(pready),
      .pslverr_i(pslverr),
      .irq_i(irq)
  );

  // register access

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic reg_access(input logic write, input logic [ApbAddrW-1:0] address,
                            input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                            input logic expect_error, input bit check_waits);
    tb_apb_request item;
    item = new();
    item.write = write;
    item.address = address;
    item.wdata = wdata;
    apb.transfer(item);
    rdata = item.rdata;
    if (item.error !== expect_error)
      fail($sformatf(
           "apb %s %04h: pslverr %0d, expected %0d",
           write ? "write" : "read",
           address,
           item.error,
           expect_error
           ));
    if (check_waits && expected_waits(address) >= 0 && item.waits != expected_waits(address))
      fail($sformatf(
           "apb access to %04h took %0d wait states, expected %0d",
           address,
           item.waits,
           expected_waits(
               address
           )
           ));
  endtask

  task automatic reg_write(input logic [ApbAddrW-1:0] address, input logic [ApbDataW-1:0] wdata,
                           input logic expect_error = 1'b0);
    logic [ApbDataW-1:0] unused;
    reg_access(1'b1, address, wdata, unused, expect_error, 1'b1);
  endtask

  task automatic reg_read(input logic [ApbAddrW-1:0] address, output logic [ApbDataW-1:0] rdata,
                          input logic expect_error = 1'b0);
    reg_access(1'b0, address, '0, rdata, expect_error, 1'b1);
  endtask

  task automatic reg_check(input logic [ApbAddrW-1:0] address, input logic [ApbDataW-1:0] expected,
                           input string name);
    logic [ApbDataW-1:0] value;
    reg_read(address, value);
    if (value !== expected)
      fail($sformatf("%s at %04h reads %08h, expected %08h", name, address, value, expected));
  endtask

  // stimulus

  task automatic apply_reset();
    rst_ni <= 1'b0;
    wait_cycles(ResetHold);
    rst_ni <= 1'b1;
    wait_cycles(ResetCycles);
  endtask

  task automatic start_run();
    reg_write(RegCtrl, 32'h1);
    wait_cycles(8);
  endtask

  // the edge after which the next cycle has the given slot position
  task automatic wait_slot_cycle(int unsigned position);
    do
      @(posedge clk_i);
    while (!sb.state.aligned || (cycle + 1 - sb.state.align_cycle) % SlotCycles != position);
  endtask

  function automatic void queue_frames(tb_event events[$]);
    foreach (events[index]) begin
      for (int unsigned link = 0; link < NumLinks; link++) begin
        link_queue[link].push_back(events[index].frame_of(link));
      end
    end
  endfunction

  task automatic send_all(tb_event events[$]);
    if (links_idle() && driver_busy == '0 && sb.state.aligned) wait_slot_cycle(LastCycle);
    @(negedge clk_i);
    queue_frames(events);
    if (dump_path != "") write_cases(dump_path, events);
  endtask

  // headers on a set of links at one cycle of a span, outside any slot
  task automatic send_headers(int unsigned span, int unsigned at_cycle, logic [NumLinks-1:0] links,
                              logic [TagW-1:0] tag);
    @(negedge clk_i);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      tb_link_frame frame;
      frame = new(span);
      frame.header = links[link];
      frame.header_cycle = at_cycle;
      frame.header_word = {20'($urandom), tag};
      link_queue[link].push_back(frame);
    end
  endtask

  task automatic wait_links();
    do @(posedge clk_i); while (!links_idle() || driver_busy != '0);
    wait_cycles(2);
  endtask

  task automatic wait_events(int unsigned count);
    int unsigned target;
    target = sb.state.events_seen + count;
    do @(posedge clk_i); while (sb.state.events_seen < target);
  endtask

  // final checks

  task automatic check_counters();
    logic [ApbDataW-1:0] value;
    logic [ApbAddrW-1:0] addresses[$];
    for (int unsigned link = 0; link < NumLinks; link++) begin
      for (int unsigned cause = 0; cause < LinkCauses; cause++) begin
        addresses.push_back(CntLinkBase + 16 * link + 4 * cause);
      end
    end
    for (int unsigned mem = 0; mem < NumMems; mem++) begin
      addresses.push_back(CntPortBase + 4 * mem);
      addresses.push_back(CntBudgetBase + 4 * mem);
    end
    for (int unsigned region = 0; region < NumRegions; region++) begin
      for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
        addresses.push_back(CntPairBase + RegionCounterStride * region + 4 * stype);
        addresses.push_back(CntSeedBufBase + RegionCounterStride * region + 4 * stype);
        addresses.push_back(CntMatchBase + RegionCounterStride * region + 4 * stype);
        addresses.push_back(CntFitBase + RegionCounterStride * region + 4 * stype);
      end
      addresses.push_back(CntGuestBase + 4 * region);
      addresses.push_back(CntMergeBase + 4 * region);
      addresses.push_back(CntDupBase + 4 * region);
      addresses.push_back(CntCapBase + 4 * region);
    end
    addresses.push_back(CntOverflow);
    addresses.push_back(CntPageDrop);
    addresses.push_back(CntReadoutDrop);
    addresses.push_back(CntUnrouted);
    addresses.push_back(CntReadoutWritten);
    for (int unsigned stype = 0; stype < TbNumTypes; stype++)
      addresses.push_back(CntGrantBase + 4 * stype);
    foreach (addresses[index]) begin
      reg_read(addresses[index], value);
      if (value !== 32'(sb.expected_counter(addresses[index])))
        fail($sformatf(
             "counter %04h reads %0d, expected %0d",
             addresses[index],
             value,
             sb.expected_counter(
                 addresses[index]
             )
             ));
    end
  endtask

  task automatic check_status();
    reg_check(RegStatus, sb.expected_status(), "STATUS");
    reg_check(RegIrqStatus, sb.expected_irq_status(), "IRQ_STATUS");
    reg_check(RegEventCount, sb.state.event_count, "EVENT_COUNT");
    if (irq !== sb.expected_irq()) fail($sformatf("irq_o is %0d", irq));
  endtask

  task automatic drain();
    wait_links();
    trk_sink.set_mode(SINK_HIGH);
    ro_sink.set_mode(SINK_HIGH);
    do
      @(posedge clk_i);
    while (sb.outputs_pending() || cycle < sb.state.last_event_start + LatencyCycles +
           DrainMargin || cycle < sb.last_readout + DrainMargin);
    sb.close_records();
  endtask

  task automatic finish_test();
    drain();
    check_counters();
    check_status();
    $display("PASS %s: %0d events since reset, %0d records, %0d page drops, %0d record drops",
             test_name, sb.state.event_count, sb.records_written, sb.expected_counter(CntPageDrop),
             sb.expected_counter(CntReadoutDrop));
    $finish;
  endtask

  // event lists

  function automatic tb_event track_event(int unsigned tracks, int unsigned noise);
    if (tracks > max_tracks) tracks = max_tracks;
    return gen.track_event(tracks, noise);
  endfunction

  function automatic tb_event full_event(int unsigned tracks);
    tb_event event_item;
    event_item = track_event(tracks, 0);
    gen.fill_links(event_item);
    return event_item;
  endfunction

  function automatic void randomize_framing(tb_event event_item);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      event_item.header_upper[link] = (32 - TagW)'(urange(0, (1 << (32 - TagW)) - 1));
      if (urange(0, 3) == 0) event_item.trailer_delay[link] = urange(1, 20);
      if (urange(0, 5) == 0) event_item.insert_idle(link, urange(0, 40), urange(1, 8));
    end
  endfunction

  // tests

  task automatic test_smoke();
    logic [ApbDataW-1:0] value;
    tb_event events[$];
    apply_reset();
    reg_check(RegId, IdValue, "ID");
    reg_check(RegBuild, BuildValue, "BUILD");
    reg_check(RegCtrl, '0, "CTRL");
    reg_check(RegLinkEn, LinkEnReset, "LINK_EN");
    reg_check(RegAlignCfg, AlignCfgReset, "ALIGN_CFG");
    reg_check(RegStatus, sb.expected_status(), "STATUS");
    reg_write(RegId, 32'h1234_5678, 1'b1);
    reg_check(RegId, IdValue, "ID");
    reg_read(16'h0028, value, 1'b1);
    if (value !== '0) fail("unmapped read returns data");
    reg_check(RegSpyCtrl, '0, "SPY_CTRL");
    reg_check(bank_address(1'b0, 'h2C), 32'(DefaultConsts.q_hits), "q_hits");
    start_run();
    for (int unsigned index = 0; index < 4; index++) begin
      tb_event event_item;
      event_item = new(TagW'(16'h100 + index));
      void'(gen.add_track(event_item, index % TbNumTypes));
      events.push_back(event_item);
    end
    send_all(events);
    drain();
    check_counters();
    check_status();
    reg_write(RegCounterClear, 32'h1);
  endtask

  task automatic test_random();
    tb_event events[$];
    apply_reset();
    start_run();
    repeat (20) begin
      tb_event event_item;
      event_item = track_event(urange(1, 6), urange(10, 80));
      randomize_framing(event_item);
      events.push_back(event_item);
    end
    send_all(events);
  endtask

  task automatic test_empty_between_full();
    tb_event events[$];
    tb_event empty_slot;
    apply_reset();
    start_run();
    empty_slot = new('0, 1'b1);
    events.push_back(full_event(48));
    events.push_back(empty_slot);
    events.push_back(full_event(48));
    events.push_back(empty_slot);
    events.push_back(full_event(48));
    send_all(events);
  endtask

  task automatic test_crc_last_word();
    tb_event events[$];
    int unsigned links[3] = '{0, 11, NumLinks - 1};
    apply_reset();
    start_run();
    foreach (links[index]) begin
      tb_event event_item;
      event_item = full_event(12);
      event_item.set_fault(links[index], FAULT_CORRUPT_LAST);
      events.push_back(event_item);
    end
    events.push_back(full_event(12));
    send_all(events);
  endtask

  task automatic test_full_links();
    tb_event events[$];
    apply_reset();
    start_run();
    repeat (3) events.push_back(full_event(16));
    send_all(events);
  endtask

  task automatic test_boundary();
    tb_event events[$];
    int regions[4] = '{0, NumRegions - 1, 3, 4};
    int sides[4] = '{-1, 1, -1, 1};
    types_setup(all_types_bank());
    start_run();
    for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
      tb_event event_item;
      event_item = new(random_tag());
      if (!gen.add_typed_track(event_item, stype, regions[stype%4], sides[stype%4]))
        fail("no boundary track could be placed");
      events.push_back(event_item);
    end
    send_all(events);
  endtask

  task automatic test_range_edges();
    tb_event events[$];
    tb_event event_item;
    longint unsigned phis[$];
    int zs[$];
    int unsigned band;
    int unsigned zband;
    int rs[2] = '{0, (1 << RadiusW) - 1};

    apply_reset();
    start_run();
    band = DefaultConsts.edge_band;
    zband = DefaultConsts.z_band;
    phis = '{
        0,
        1,
        band - 1,
        band,
        RegionSpan - band - 1,
        RegionSpan - band,
        RegionSpan - 1,
        RegionSpan,
        NumRegions * RegionSpan - 1,
        (NumRegions - 1) * RegionSpan + band - 1
    };
    zs = '{
        -(1 << (ZW - 1)),
        (1 << (ZW - 1)) - 1,
        -int'(zband) - 1,
        -int'(zband),
        int'(zband) - 1,
        int'(zband),
        0,
        -1
    };

    // every field at its edges
    event_item = new('0);
    for (int unsigned layer = 0; layer < (1 << LayerW); layer++) begin
      foreach (phis[index]) begin
        stub_word_t word;
        word = gen.stub_word(
            layer,
            layer < NumLayers ? DefaultConsts.radius[layer] : rs[index%2],
            phis[index],
            zs[(index+layer)%zs.size()]
        );
        word.bend = index % 2 ? BendW'(-16) : BendW'(15);
        word.module_id = index % 2 ? '0 : '1;
        word.spare = index % 2 ? '0 : '1;
        void'(event_item.place(word));
      end
    end
    foreach (rs[index]) void'(event_item.place(gen.stub_word(2, rs[index], 1000, 0)));
    for (int unsigned link = 0; link < NumLinks; link++) event_item.header_upper[link] = '1;
    events.push_back(event_item);

    // steep and curved tracks against the cuts
    event_item = new('1);
    for (int unsigned count = 0; count < 8; count++) begin
      void'(gen.add_track(event_item, count % TbNumTypes, -1, 0, 2.95));
    end
    events.push_back(event_item);

    // band edges in one event with tracks
    event_item = track_event(4, 0);
    foreach (zs[index]) begin
      void'(event_item.place(
          gen.stub_word(0, DefaultConsts.radius[0], band - 1 + index, zs[index])
      ));
      void'(event_item.place(
          gen.stub_word(1, DefaultConsts.radius[1], RegionSpan - band + index, zs[index])
      ));
    end
    events.push_back(event_item);
    send_all(events);
  endtask

  task automatic test_spurious_header();
    tb_event events[$];
    tb_event event_item;
    logic [NumLinks-1:0] below;
    apply_reset();
    start_run();

    // a header on one link short of the threshold, then a lone header, neither aligns
    below = '0;
    for (int unsigned link = 0; link < AlignCfgReset[4:0] - 1; link++) below[link] = 1'b1;
    send_headers(40, 10, below, 12'h5A5);
    send_headers(40, 25, 24'h100000, 12'h5A5);
    wait_links();
    if (sb.state.aligned) fail("aligned on headers below the threshold");

    event_item = track_event(3, 20);
    event_item.set_fault(0, FAULT_WRONG_TAG);
    events.push_back(event_item);

    // lowest link alone, the next thirteen agree, the rest carry a third tag
    event_item = track_event(3, 20);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      event_item.tag_override[link] = 1'b1;
      event_item.link_tag[link] = link == 0 ? 12'h00C : link <= 13 ? 12'h00B : 12'h00A;
    end
    events.push_back(event_item);

    event_item = track_event(3, 20);
    event_item.set_fault(0, FAULT_WRONG_TAG);
    event_item.set_fault(5, FAULT_SPURIOUS_HEADER);
    events.push_back(event_item);

    events.push_back(track_event(3, 20));
    send_all(events);
  endtask

  task automatic test_link_errors();
    tb_event events[$];
    tb_event event_item;
    int unsigned faults;
    apply_reset();
    reg_write(RegLinkEn, LinkEnReset & ~32'h1000);
    start_run();

    event_item = track_event(6, 40);
    event_item.set_fault(1, FAULT_BAD_CRC);
    event_item.set_fault(2, FAULT_NO_HEADER);
    event_item.set_fault(3, FAULT_NO_TRAILER);
    event_item.set_fault(4, FAULT_SPURIOUS_HEADER);
    event_item.set_fault(5, FAULT_SPURIOUS_TRAILER);
    event_item.set_fault(6, FAULT_STUB_AFTER_TRAILER);
    event_item.set_fault(7, FAULT_WRONG_TAG);
    event_item.insert_idle(8, 10, 12);
    event_item.trailer_delay[9] = 30;
    event_item.silent[10] = 1'b1;
    event_item.set_fault(11, FAULT_BAD_CRC);
    event_item.set_fault(11, FAULT_STUB_AFTER_TRAILER);
    event_item.set_fault(12, FAULT_BAD_CRC);
    events.push_back(event_item);

    repeat (8) begin
      event_item = track_event(urange(2, 6), urange(20, 60));
      randomize_framing(event_item);
      faults = urange(1, 4);
      repeat (faults) begin
        event_item.set_fault(urange(0, NumLinks - 1), fault_e'(urange(0, NumFaults - 1)));
      end
      events.push_back(event_item);
    end
    send_all(events);
  endtask

  // The late header is the one word that leaves the crc at its initial value, so its trailer
  // matches whether or not the crc takes the late header in. The event carries its tag.
  localparam logic [31:0] LateHeaderWord = 32'hB950_9BB6;
  localparam int unsigned LateHeaderLink = 3;
  localparam int unsigned LateHeaderCycle = 3;
  localparam int unsigned LateTrailerCycle = 20;
  localparam int unsigned SecondHeaderCycle = 9;

  // link 3 carries stubs in every other cycle from 4 to 18 and its trailer in cycle 20
  function automatic tb_event late_header_event(logic [TagW-1:0] tag);
    tb_event event_item;
    event_item = new(tag);
    void'(gen.add_track(event_item, 0, 1));
    void'(gen.add_track(event_item, 2, 4));
    gen.add_noise(event_item, 40);
    for (int index = event_item.stubs.size() - 1; index >= 0; index--) begin
      if (event_item.stubs[index].link == LateHeaderLink) event_item.stubs.delete(index);
    end
    for (int unsigned cycle = 0; cycle < SlotCycles; cycle++)
      event_item.used[LateHeaderLink][cycle] = 1'b0;
    event_item.load[LateHeaderLink] = 0;
    for (int unsigned cycle = LateHeaderCycle + 1; cycle <= LateTrailerCycle - 2; cycle += 2)
      void'(event_item.add_stub(LateHeaderLink, cycle, gen.noise_word()));
    event_item.trailer_delay[LateHeaderLink] = 2;
    return event_item;
  endfunction

  task automatic late_header_counts(string what, int unsigned header, int unsigned frame);
    logic [ApbAddrW-1:0] base;
    base = CntLinkBase + 16 * LateHeaderLink;
    reg_check(base, header, {what, ", header counter of link 3"});
    reg_check(base + 4, 0, {what, ", crc counter of link 3"});
    reg_check(base + 8, frame, {what, ", frame counter of link 3"});
  endtask

  // a header after cycle 0 fails the frame check, with and without a header in cycle 0
  task automatic test_late_header();
    tb_event events[$];
    tb_event event_item;
    timed_frame_t late;
    if (crc_update(CrcInitial, 64'(LateHeaderWord), HeaderBits) != CrcInitial)
      fail("the late header word changes the crc");
    apply_reset();
    start_run();

    // no header in cycle 0, the header in cycle 3
    event_item = late_header_event(LateHeaderWord[TagW-1:0]);
    event_item.set_fault(LateHeaderLink, FAULT_NO_HEADER);
    late.cycle = LateHeaderCycle;
    late.kind = FRAME_HEADER;
    late.word = LateHeaderWord;
    event_item.extra_frames[LateHeaderLink].push_back(late);
    events.push_back(event_item);
    send_all(events);
    drain();
    check_counters();
    late_header_counts("late header", 1, 1);

    // a header in cycle 0 and a second one in cycle 9
    reg_write(RegCounterClear, 32'h1);
    events.delete();
    event_item = late_header_event(random_tag());
    late.cycle = SecondHeaderCycle;
    late.word = {20'h0, event_item.tag};
    event_item.extra_frames[LateHeaderLink].push_back(late);
    events.push_back(event_item);
    send_all(events);
    drain();
    late_header_counts("second header", 0, 1);
  endtask

  task automatic test_swap_last_cycle();
    tb_event events[$];
    longint unsigned swap_done;
    apply_reset();
    start_run();
    repeat (40) events.push_back(track_event(urange(2, 5), urange(10, 40)));
    send_all(events);
    wait_events(3);

    // shadow writes during traffic, unused bits read back as zero
    if (sb.bank_in_use(1'b1)) fail("shadow bank in use before any swap");
    reg_write(bank_address(1'b1, 'h2C), 32'hFFFF_FFFF);
    reg_check(bank_address(1'b1, 'h2C), 32'h7, "shadow q_hits");
    reg_write(bank_address(1'b1, 'h1200), 32'h2);
    reg_write(bank_address(1'b1, 'h24), 32'h64);
    reg_check(bank_address(1'b1, 'h1200), 32'h2, "shadow region_cap");
    reg_write(bank_address(1'b0, 'h2C), 32'h3, 1'b1);
    reg_check(bank_address(1'b0, 'h2C), 32'(DefaultConsts.q_hits), "active q_hits");

    // request completing in cycle 71 takes effect one slot later than the next
    wait_slot_cycle(SlotCycles - 2);
    reg_write(RegSwap, 32'h1);
    swap_done = apb.last_done;
    if ((swap_done - sb.state.align_cycle) % SlotCycles != LastCycle)
      fail("swap request missed cycle 71");
    reg_check(RegSwap, 32'h1, "SWAP pending");
    reg_write(RegSwap, 32'h1);
    reg_write(bank_address(1'b1, 'h2C), 32'h5, 1'b1);
    do @(posedge clk_i); while (sb.state.pending);
    if (cycle < swap_done + 1 + SlotCycles || cycle > swap_done + 2 + SlotCycles)
      fail("swap taken at the wrong slot by the bench");
    wait_cycles(4);
    reg_check(RegStatus, sb.expected_status(), "STATUS after swap");
    if (!sb.bank_in_use(1'b0)) fail("old bank free while its events are in flight");
    reg_write(bank_address(1'b0, 'h2C), 32'h4, 1'b1);

    // the old bank frees at the release of its last event
    do @(posedge clk_i); while (sb.bank_in_use(1'b0));
    wait_cycles(8);
    reg_check(RegStatus, sb.expected_status(), "STATUS after release");
    reg_write(bank_address(1'b0, 'hE00), 32'd12);
    reg_write(RegSwap, 32'h1);
    wait_cycles(8);
    reg_check(RegStatus, sb.expected_status(), "STATUS after refused swap");
    reg_check(RegSwap, 32'h0, "SWAP after refusal");
    reg_write(bank_address(1'b0, 'hE00), 32'(DefaultConsts.fit_quota[0][0]));

    // interrupts follow the enables
    reg_write(RegIrqEnable, 32'h6);
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq_o low with swap status bits enabled");
    reg_write(RegIrqStatus, 32'h6);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq_o high after clearing the swap status bits");
  endtask

  task automatic test_backpressure();
    tb_event events[$];
    longint unsigned page_check;
    int unsigned words[2];
    apply_reset();
    start_run();
    sb.on_time_check = 1'b0;
    trk_sink.set_mode(SINK_LOW);
    repeat (48) events.push_back(track_event(urange(2, 8), urange(10, 40)));
    send_all(events);

    // event 0 ends in cycle 720 of event 8, which is dropped, event 1 ends one cycle before that of event 9
    wait_events(2);
    words[0]   = sb.track_queue[0].out.words.size();
    words[1]   = sb.track_queue[1].out.words.size();
    page_check = sb.track_queue[0].start + (OutPages * SlotCycles) + WinFormat;
    trk_sink.add_window(page_check - words[0] + 1, page_check);
    trk_sink.add_window(page_check + SlotCycles - words[1], page_check + SlotCycles - 1);
    trk_sink.set_mode(SINK_WINDOWS);
    do @(posedge clk_i); while (cycle < page_check + SlotCycles + 2);
    if (sb.expected_counter(CntPageDrop) != 1) fail("page boundary events not dropped as planned");

    trk_sink.percent = 40;
    trk_sink.set_mode(SINK_RANDOM);
    wait_events(16);
    trk_sink.set_stretch(1500, 3500, 40, 400);
    trk_sink.set_mode(SINK_STRETCH);
  endtask

  task automatic test_readout_backpressure();
    tb_event events[$];
    apply_reset();
    reg_write(RegIrqEnable, 32'h8);
    start_run();
    ro_sink.set_stretch(1500, 4000, 30, 150);
    ro_sink.set_mode(SINK_STRETCH);
    repeat (60) events.push_back(track_event(urange(1, 4), urange(5, 30)));
    send_all(events);
  endtask

  // the fifo fills with the records of events 0 to 15, then four words leave once after the
  // record of event 17 is due and once before the formatter window of event 19
  task automatic test_readout_fifo_edge();
    tb_event events[$];
    longint unsigned late_start;
    longint unsigned early_start;
    apply_reset();
    start_run();
    ro_sink.set_mode(SINK_WINDOWS);
    repeat (24) events.push_back(track_event(urange(1, 4), urange(5, 30)));
    send_all(events);
    wait_events(1);

    late_start  = sb.state.align_cycle + 17 * SlotCycles;
    early_start = sb.state.align_cycle + 19 * SlotCycles;
    ro_sink.add_window(late_start + WinFormat + 40,
                       late_start + WinFormat + 40 + ReadoutRecordWords - 1);
    ro_sink.add_window(early_start + WinFormat - 20,
                       early_start + WinFormat - 20 + ReadoutRecordWords - 1);
    do @(posedge clk_i); while (cycle < early_start + WinFormat + SlotCycles);
    if (sb.readout_accepts.size() != 2 * ReadoutRecordWords)
      fail($sformatf(
           "%0d readout words accepted in the two windows, expected %0d",
           sb.readout_accepts.size(),
           2 * ReadoutRecordWords
           ));
  endtask

  // reset rises after the hold, and the frames start in the first cycle after reset ends
  task automatic release_reset(tb_event events[$], output longint unsigned first_live);
    wait_cycles(ResetHold);
    rst_ni <= 1'b1;
    first_live = cycle + 1 + ResetCycles;
    @(posedge clk_i);
    flush_links();
    @(negedge clk_i);
    queue_frames(events);
  endtask

  // reset pulse in mid-traffic, frames restart in the first cycle after it
  task automatic reset_pulse(tb_event events[$], bit access_in_reset);
    longint unsigned first_live;
    tb_apb_request   item;
    rst_ni <= 1'b0;
    wait_cycles(3);
    item = new();
    item.write = 1'b0;
    item.address = RegId;
    fork
      if (access_in_reset) apb.transfer(item);
      release_reset(events, first_live);
    join
    if (access_in_reset) begin
      if (item.rdata !== IdValue || item.error) fail("apb read started in reset returns bad data");
      if (item.done_cycle != first_live)
        fail($sformatf(
             "apb read started in reset completes at cycle %0d, reset ends at %0d",
             item.done_cycle,
             first_live
             ));
      reg_write(RegCtrl, 32'h1);
    end else begin
      @(posedge clk_i);
      reg_write(RegCtrl, 32'h1);
      if (apb.last_done != first_live + 1)
        fail("apb access not set up in the first cycle after reset");
    end
  endtask

  task automatic test_reset_mid_traffic();
    tb_event events[$];
    apply_reset();
    start_run();
    repeat (24) events.push_back(track_event(urange(1, 5), urange(10, 40)));
    send_all(events);
    wait_events(16);
    wait_cycles(urange(0, SlotCycles - 1));

    events.delete();
    repeat (8) events.push_back(track_event(urange(1, 5), urange(10, 40)));
    reset_pulse(events, 1'b1);
    wait_events(4);
    wait_cycles(urange(300, 600));

    events.delete();
    repeat (8) events.push_back(track_event(urange(1, 5), urange(10, 40)));
    reset_pulse(events, 1'b0);
  endtask

  function automatic int unsigned slot_position(longint unsigned at_cycle);
    return int'((at_cycle - sb.state.align_cycle) % SlotCycles);
  endfunction

  function automatic int unsigned track_count(gct_model_pkg::slot_out out);
    return out.words.size() - 1;
  endfunction

  // sends the events and returns the model's result for each once its slot has ended
  task automatic send_and_wait(tb_event events[$], output gct_model_pkg::slot_out results[$]);
    int unsigned first;
    first = sb.state.events_seen;
    send_all(events);
    wait_events(events.size());
    results = sb.state.history[first:first+events.size()-1];
  endtask

  task automatic test_swap_first_cycle();
    tb_event events[$];
    longint unsigned first_done;
    longint unsigned done;
    apply_reset();
    start_run();
    repeat (30) events.push_back(track_event(urange(2, 4), urange(10, 30)));
    send_all(events);
    wait_events(2);

    // shadow values that change the quality bits of every track
    reg_write(bank_address(1'b1, 'h2C), 32'h7);
    reg_write(bank_address(1'b1, 'h24), 32'h0);
    reg_check(bank_address(1'b1, 'h2C), 32'h7, "shadow q_hits");
    reg_write(bank_address(1'b0, 'h2C), 32'h1, 1'b1);
    reg_write(bank_address(1'b0, 'h120C), 32'h0, 1'b1);
    reg_check(bank_address(1'b0, 'h2C), 32'(DefaultConsts.q_hits), "active q_hits");
    reg_check(bank_address(1'b0, 'h120C), 32'(DefaultConsts.region_cap[3]), "active region_cap");

    // a request completing in cycle 0 takes effect at the next slot start
    wait_slot_cycle(LastCycle);
    reg_write(RegSwap, 32'h1);
    first_done = apb.last_done;
    if (slot_position(first_done) != 0) fail("swap request missed cycle 0");
    reg_check(RegSwap, 32'h1, "SWAP pending");
    reg_write(bank_address(1'b1, 'h2C), 32'h3, 1'b1);
    reg_check(bank_address(1'b1, 'h2C), 32'h7, "pending q_hits");

    // a second request in cycle 70 is ignored, a restart would take the swap one slot later
    wait_slot_cycle(SlotCycles - 3);
    reg_write(RegSwap, 32'h1);
    if (apb.last_done != first_done + SlotCycles - 2) fail("second swap request missed cycle 70");
    do @(posedge clk_i); while (sb.state.pending);
    if (sb.state.swap_taken != first_done + SlotCycles)
      fail("swap taken at the wrong slot by the bench");
    wait_cycles(4);
    reg_check(RegStatus, sb.expected_status(), "STATUS after swap");
    reg_check(RegSwap, 32'h0, "SWAP after swap");

    // the old bank refuses writes until its last event is released
    reg_write(bank_address(1'b0, 'h2C), 32'h3, 1'b1);
    reg_check(bank_address(1'b0, 'h2C), 32'(DefaultConsts.q_hits), "old q_hits");
    do @(posedge clk_i); while (sb.bank_in_use(1'b0));
    wait_cycles(8);
    reg_write(bank_address(1'b0, 'h2C), 32'h3);
    reg_write(bank_address(1'b0, 'h28), 32'd800);

    // a request completing in cycle 69 still meets the next slot start
    wait_slot_cycle(SlotCycles - 4);
    reg_write(RegSwap, 32'h1);
    done = apb.last_done;
    if (slot_position(done) != SlotCycles - 3) fail("swap request missed cycle 69");
    do @(posedge clk_i); while (sb.state.pending);
    if (sb.state.swap_taken != done + SwapDelay) fail("swap taken at the wrong slot by the bench");
  endtask

  task automatic test_single_tracks();
    tb_event events[$];
    gct_model_pkg::slot_out results[$];
    int unsigned regions[$];
    types_setup(all_types_bank());
    start_run();

    // every seed type twice and every region twice, each chain chosen so that the model sends
    // exactly one track of its region and type
    for (int unsigned index = 0; index < 2 * TbNumTypes; index++) begin
      tb_event event_item;
      int unsigned region;
      int unsigned stype;
      bit found;
      stype  = index % TbNumTypes;
      region = (index + index / TbNumTypes) % NumRegions;
      found  = 1'b0;
      for (int attempt = 0; attempt < 40 && !found; attempt++) begin
        gct_model_pkg::slot_out out;
        cid_t cid;
        event_item = new(random_tag());
        if (!gen.add_typed_track(event_item, stype, region)) continue;
        out = preview_event(event_item, sb.state.banks[sb.state.active]);
        if (track_count(out) != 1) continue;
        cid = out.words[1][30:20];
        found = cid.region == region && cid.stype == stype;
      end
      if (!found) fail($sformatf("no chain gives one track of region %0d type %0d", region, stype));
      events.push_back(event_item);
      regions.push_back(region);
    end
    send_and_wait(events, results);

    // the stimulus is void unless each event gives one track of its region and seed type
    foreach (results[index]) begin
      int unsigned tracks;
      cid_t cid;
      tracks = track_count(results[index]);
      cid = results[index].words[tracks][30:20];
      if (tracks != 1 || cid.region != regions[index] || cid.stype != index % TbNumTypes)
        fail($sformatf(
             "single track event %0d gives %0d tracks, the last of region %0d type %0d",
             index,
             tracks,
             cid.region,
             cid.stype
             ));
    end
  endtask

  // both halves seed the track, and the type 1 candidate merges into the type 0 one, so the
  // lane holds no candidate of type 1
  function automatic bit central_merged(gct_model_pkg::slot_out out, int unsigned region);
    foreach (out.lane[region][slot]) begin
      cand_t cand;
      cand = out.lane[region][slot];
      if (cand.valid && cand.cid.stype == 1) return 1'b0;
    end
    return track_count(out) == 1 && out.words[1][27:24] == 0 && out.merges[region] >= 1;
  endfunction

  task automatic test_central_track();
    tb_event events[$];
    gct_model_pkg::slot_out results[$];
    int unsigned regions[4] = '{0, 2, 5, NumRegions - 1};
    apply_reset();
    start_run();

    // a chain found by a strip pair on a hit mask of its own may win the duplicate removal, so the
    // chains are chosen through the model
    foreach (regions[index]) begin
      tb_event event_item;
      bit found;
      found = 1'b0;
      for (int attempt = 0; attempt < 40 && !found; attempt++) begin
        event_item = new(random_tag());
        if (!gen.add_central_track(event_item, regions[index])) continue;
        found = central_merged(preview_event(event_item, sb.state.banks[sb.state.active]),
                               regions[index]);
      end
      if (!found) fail("no central track could be placed");
      events.push_back(event_item);
    end
    send_and_wait(events, results);

    foreach (results[index]) begin
      if (!central_merged(results[index], regions[index]))
        fail($sformatf(
             "central track in region %0d gives %0d tracks and %0d merges",
             regions[index],
             track_count(results[index]),
             results[index].merges[regions[index]]
             ));
    end
  endtask

  task automatic test_last_cycle_stub();
    tb_event events[$];
    tb_event event_item;
    gct_model_pkg::slot_out results[$];
    int unsigned refused;
    apply_reset();
    start_run();

    // every stub of two chains in cycle 71, so each of those links sends one stub and its trailer there
    event_item = new(random_tag());
    event_item.place_cycle = LastCycle;
    for (int unsigned stype = 0; stype < 2; stype++) begin
      if (!gen.add_track(event_item, stype, 2 * stype + 1)) fail("no track could be placed");
    end
    events.push_back(event_item);

    // six L3 copies for one memory in cycle 71, the two on the highest links are refused
    event_item = new(random_tag());
    for (int unsigned link = 0; link < PortLimit + 2; link++) begin
      void'(event_item.add_stub(
          link,
          LastCycle,
          gen.stub_word(
              2, DefaultConsts.radius[2], 4 * RegionSpan + RegionSpan / 2 + 7 * link, 100 * link)
      ));
    end
    void'(gen.add_track(event_item, 0, 1));
    void'(gen.add_track(event_item, 1, 6));
    events.push_back(event_item);
    send_and_wait(events, results);

    if (track_count(results[0]) != 2)
      fail($sformatf("cycle 71 chains give %0d tracks", track_count(results[0])));
    refused = results[1].port_trunc.sum();
    if (refused != 2) fail($sformatf("%0d copies refused in cycle 71, expected 2", refused));
  endtask

  // reset while both streams wait, then every port is used in the first cycle after it
  task automatic test_reset_ports();
    tb_event events[$];
    tb_apb_request item;
    longint unsigned planned_live;
    longint unsigned first_live;
    apply_reset();
    start_run();
    sb.on_time_check = 1'b0;
    trk_sink.set_mode(SINK_LOW);
    ro_sink.set_mode(SINK_LOW);
    repeat (20) events.push_back(track_event(urange(1, 4), urange(10, 30)));
    send_all(events);
    wait_events(17);
    if (trk_tvalid !== 1'b1 || ro_tvalid !== 1'b1) fail("streams not stalled before the reset");

    events.delete();
    repeat (6) events.push_back(track_event(urange(1, 4), urange(10, 30)));
    rst_ni <= 1'b0;
    trk_sink.set_mode(SINK_WINDOWS);
    ro_sink.set_mode(SINK_WINDOWS);
    wait_cycles(3);
    item = new();
    item.write = 1'b1;
    item.address = RegCtrl;
    item.wdata = 32'h1;
    planned_live = cycle + ResetHold + 1 + ResetCycles;
    trk_sink.add_window(planned_live, '1);
    ro_sink.add_window(planned_live, '1);
    fork
      apb.transfer(item);
      release_reset(events, first_live);
    join
    if (first_live != planned_live) fail("sinks opened at the wrong cycle by the bench");
    if (item.error || item.done_cycle != first_live)
      fail($sformatf(
           "run bit write started in reset completes at cycle %0d with pslverr %0d, reset ends at %0d",
           item.done_cycle,
           item.error,
           first_live
           ));

    // the run bit counts from the cycle after its write, so the first slot's headers are ignored
    wait_cycles(4);
    if (sb.state.aligned) fail("aligned on headers of the cycle the run bit was written");
  endtask

  // pointer and credit of every region before the first and before the second probe
  function automatic bit arbiter_moved(tb_event events[$]);
    gct_model_pkg::gct_model model;
    int unsigned pointers[2][NumRegions];
    int unsigned credits[2][NumRegions];
    model = new(TbBuild);
    foreach (events[index]) begin
      if (index == 1 || index == 3) begin
        pointers[index/2] = model.arb_ptr;
        credits[index/2]  = model.arb_credit;
      end
      void'(model.run_slot(bad_slot(events[index])));
    end
    return pointers[0] != pointers[1] || credits[0] != credits[1];
  endfunction

  // a probe event gives the same words after a region flood and after a quiet event
  task automatic test_isolation();
    tb_event events[$];
    tb_event event_item;
    tb_event probe;
    gct_model_pkg::slot_out results[$];
    gct_model_pkg::slot_out after_flood;
    gct_model_pkg::slot_out after_quiet;
    apply_reset();
    start_run();

    event_item = new(random_tag());
    repeat (24) void'(gen.add_track(event_item, urange(0, TbNumTypes - 1), 2));
    events.push_back(event_item);
    probe = new(random_tag());
    for (int unsigned region = 0; region < NumRegions; region++) begin
      void'(gen.add_track(probe, region % TbNumTypes, region));
      void'(gen.add_central_track(probe, region));
    end
    gen.add_noise(probe, 40);
    events.push_back(probe);
    event_item = new(random_tag());
    void'(gen.add_track(event_item, 0, 6));
    events.push_back(event_item);
    events.push_back(probe);
    send_and_wait(events, results);

    after_flood = results[1];
    after_quiet = results[3];
    if (!arbiter_moved(events))
      fail("the probe meets the same arbiter state after the flood and after the quiet event");
    if (after_flood.words[0][107:71] !== after_quiet.words[0][107:71])
      fail("probe headers differ after the flood and after the quiet event");
    if (after_flood.words.size() != after_quiet.words.size())
      fail("probe track counts differ after the flood and after the quiet event");
    for (int index = 1; index < after_flood.words.size(); index++) begin
      if (after_flood.words[index] !== after_quiet.words[index])
        fail($sformatf("probe track %0d differs after the flood and after the quiet event", index));
    end
  endtask

  // central chains seed in both halves, merged before the fit so that every chain gives one track
  task automatic test_merges();
    tb_event events[$];
    gct_model_pkg::slot_out results[$];
    int unsigned chains[$];
    apply_reset();
    start_run();
    repeat (2) begin
      tb_event event_item;
      int unsigned placed;
      event_item = new(random_tag());
      placed = 0;
      for (int unsigned region = 0; region < NumRegions; region++) begin
        repeat (5) placed += gen.add_central_track(event_item, region);
      end
      events.push_back(event_item);
      chains.push_back(placed);
    end
    send_and_wait(events, results);

    foreach (results[index]) begin
      int unsigned tracks;
      int unsigned merges;
      tracks = track_count(results[index]);
      merges = results[index].merges.sum();
      if (tracks < chains[index] || merges < chains[index])
        fail($sformatf(
             "%0d central chains give %0d tracks and %0d merges", chains[index], tracks, merges));
    end
  endtask

  task automatic test_case();
    tb_event events[$];
    string   path;
    if (!$value$plusargs("CASE=%s", path)) fail("test case needs +CASE=<file>");
    read_cases(path, events);
    apply_reset();
    start_run();
    send_all(events);
  endtask

  `include "tb/tb_corner.svh"
  `include "tb/tb_bad_link.svh"
  `include "tb/tb_probe.svh"
  `include "tb/tb_types.svh"
  `include "tb/tb_edges.svh"
  `include "tb/tb_bands.svh"
  `include "tb/tb_readback.svh"
  `include "tb/tb_readout.svh"
  `include "tb/tb_displaced.svh"
  `include "tb/tb_spy.svh"

  // test selector

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("DUMP=%s", dump_path)) dump_path = "";
    if (!$value$plusargs("MAX_TRACKS=%d", max_tracks)) max_tracks = MaxTracks;
    if ($value$plusargs("WATCHDOG=%d", watchdog)) $display("watchdog at cycle %0d", watchdog);
    process::self().srandom(seed);
    void'($urandom(seed));
    gen = new();
    sb.on_time_check = 1'b1;
    $display("test %s seed %0d", test_name, seed);
    case (test_name)
      "smoke": test_smoke();
      "random": test_random();
      "empty_between_full": test_empty_between_full();
      "crc_last_word": test_crc_last_word();
      "full_links": test_full_links();
      "boundary": test_boundary();
      "range_edges": test_range_edges();
      "spurious_header": test_spurious_header();
      "link_errors": test_link_errors();
      "late_header": test_late_header();
      "swap_last_cycle": test_swap_last_cycle();
      "backpressure": test_backpressure();
      "readout_backpressure": test_readout_backpressure();
      "readout_fifo_edge": test_readout_fifo_edge();
      "readout_isolation": test_readout_isolation();
      "reset_mid_traffic": test_reset_mid_traffic();
      "swap_first_cycle": test_swap_first_cycle();
      "single_tracks": test_single_tracks();
      "central_track": test_central_track();
      "last_cycle_stub": test_last_cycle_stub();
      "reset_ports": test_reset_ports();
      "isolation": test_isolation();
      "quota_flood": test_quota_flood();
      "merges": test_merges();
      "corner_boundary": test_corner_boundary();
      "corner_range_edges": test_corner_range_edges();
      "corner_empty_between": test_corner_empty_between();
      "corner_crc_last_word": test_corner_crc_last_word();
      "corner_swap_last_cycle": test_corner_swap_last_cycle();
      "bad_link_tag_l1l3": test_bad_link(BAD_TAG, 0);
      "bad_link_tag_l2l4": test_bad_link(BAD_TAG, 1);
      "bad_link_tag_l5l6": test_bad_link(BAD_TAG, 2);
      "bad_link_crc_l1l3": test_bad_link(BAD_CRC, 0);
      "bad_link_crc_l2l4": test_bad_link(BAD_CRC, 1);
      "bad_link_crc_l5l6": test_bad_link(BAD_CRC, 2);
      "bad_link_frame_l1l3": test_bad_link(BAD_FRAME, 0);
      "bad_link_frame_l2l4": test_bad_link(BAD_FRAME, 1);
      "bad_link_frame_l5l6": test_bad_link(BAD_FRAME, 2);
      "apb_map": test_apb_map();
      "apb_tables": test_apb_tables();
      "const_check": test_const_check();
      "limits": test_limits();
      "stream_patterns": test_stream_patterns();
      "irq_run": test_irq_run();
      "link_enable": test_link_enable();
      "run_restart": test_run_restart();
      "reset_state": test_reset_state();
      "swap_positions": test_swap_positions();
      "counter_clear": test_counter_clear();
      "flood_boundary": test_flood_boundary();
      "boundary_pileup": test_boundary_pileup();
      "boundary_port_truncation": test_boundary_port_truncation();
      "boundary_outside_band": test_boundary_outside_band();
      "boundary_displaced_pair": test_boundary_displaced_pair();
      "flood_edge_band": test_flood_edge_band();
      "flood_band_own_stubs": test_flood_band_own_stubs();
      "flood_band_interior": test_flood_band_interior();
      "boundary_no_l1": test_boundary_no_l1();
      "boundary_displaced_l1": test_boundary_displaced_l1();
      "flood_far_edge": test_flood_far_edge();
      "flood_band_places": test_flood_band_places();
      "flood_band_guest": test_flood_band_guest();
      "boundary_remote_truncation": test_boundary_remote_truncation();
      "boundary_late_triplet": test_boundary_late_triplet();
      "boundary_l1_across": test_boundary_l1_across();
      "boundary_displaced_across": test_boundary_displaced_across();
      "grant_counters": test_grant_counters();
      "fairness": test_fairness();
      "fairness_quick": test_fairness_quick();
      "apb_readback_saturated": test_apb_readback_saturated();
      "counter_saturation": test_counter_saturation();
      "d0_tracks": test_d0_tracks();
      "latency": test_latency();
      "swap_tables": test_swap_tables();
      "spy_tag": test_spy_tag();
      "spy_every": test_spy_every();
      "spy_link_error": test_spy_link_error();
      "spy_truncation": test_spy_truncation();
      "spy_busy_drops": test_spy_busy_drops();
      "spy_size_drop": test_spy_size_drop();
      "spy_backpressure": test_spy_backpressure();
      "spy_compare": test_spy_compare();
      "spy_isolation": test_spy_isolation();
      "spy_every_hold": test_spy_every_hold();
      "spy_link_enable": test_spy_link_enable();
      "spy_reset": test_spy_reset();
      "spy_track_section": test_spy_track_section();
      "spy_every_full": test_spy_every_full();
      "case": test_case();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

  `GCT_ASSERT(LinkValidKnown, !$isunknown(link_stub_valid) && !$isunknown(link_frame_valid))

endmodule
