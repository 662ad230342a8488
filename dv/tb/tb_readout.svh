  // readout isolation

  localparam int unsigned IsolationEvents = 20;
  localparam int unsigned StallMin = 3000;
  localparam int unsigned StallMax = 6000;

  typedef struct packed {
    longint unsigned   offset;
    logic [TrackW-1:0] data;
    logic              last;
  } track_beat_t;

  bit isolation_capture;
  track_beat_t isolation_beats[$];
  longint unsigned ro_low_run;
  longint unsigned ro_low_longest;

  // accepted track words, timed from the alignment of their run
  always @(posedge clk_i) begin
    if (isolation_capture && rst_ni) begin
      if (trk_tvalid && trk_tready)
        isolation_beats.push_back('{cycle - sb.state.align_cycle, trk_tdata, trk_tlast});
      ro_low_run = ro_tready ? 0 : ro_low_run + 1;
      if (ro_low_run > ro_low_longest) ro_low_longest = ro_low_run;
    end
  end

  // The readout stream stays stalled until the last track word has left and one stall has lasted
  // StallMin cycles, so the long stalls overlap the whole track output and the fifo drops records.
  task automatic isolation_run(tb_event events[$], bit stall, output track_beat_t beats[$],
                               output int unsigned drops, output longint unsigned longest);
    apply_reset();
    isolation_beats.delete();
    ro_low_run = 0;
    ro_low_longest = 0;
    trk_sink.set_mode(SINK_HIGH);
    if (stall) begin
      ro_sink.set_stretch(StallMin, StallMax, 20, 300);
      ro_sink.level = 1'b1;
      ro_sink.set_mode(SINK_STRETCH);
    end else begin
      ro_sink.set_mode(SINK_HIGH);
    end
    start_run();
    isolation_capture = 1'b1;
    send_all(events);
    wait_events(events.size());
    do @(posedge clk_i); while (sb.outputs_pending() || (stall && ro_low_longest < StallMin));
    drain();
    isolation_capture = 1'b0;
    beats = isolation_beats;
    drops = sb.expected_counter(CntReadoutDrop);
    longest = ro_low_longest;
  endtask

  task automatic test_readout_isolation();
    tb_event events[$];
    track_beat_t free[$];
    track_beat_t stalled[$];
    int unsigned count;
    int unsigned free_drops;
    int unsigned stalled_drops;
    longint unsigned free_longest;
    longint unsigned stalled_longest;

    if (!$value$plusargs("EVENTS=%d", count)) count = IsolationEvents;
    repeat (count) begin
      tb_event event_item;
      event_item = track_event(urange(1, 8), urange(5, 40));
      randomize_framing(event_item);
      events.push_back(event_item);
    end
    watchdog = cycle + DefaultWatchdog + 4 * SlotCycles * count;

    isolation_run(events, 1'b0, free, free_drops, free_longest);
    isolation_run(events, 1'b1, stalled, stalled_drops, stalled_longest);

    // the stimulus is void without long stalls and dropped records in the second run
    if (free_drops != 0 || free_longest != 0)
      fail($sformatf("free readout run dropped %0d records, stalled %0d cycles", free_drops,
                     free_longest));
    if (stalled_drops == 0 || stalled_longest < StallMin)
      fail($sformatf("stalled readout run dropped %0d records, longest stall %0d cycles",
                     stalled_drops, stalled_longest));

    if (free.size() != stalled.size())
      fail($sformatf("%0d track words with a free readout, %0d with stalls", free.size(),
                     stalled.size()));
    foreach (free[index]) begin
      if (stalled[index] != free[index])
        fail($sformatf(
             "track word %0d: %032h last %0d at %0d free, %032h last %0d at %0d stalled",
             index,
             free[index].data,
             free[index].last,
             free[index].offset,
             stalled[index].data,
             stalled[index].last,
             stalled[index].offset
             ));
    end
    $display("readout isolation: %0d events, %0d track words equal, %0d records dropped, %s %0d",
             count, free.size(), stalled_drops, "longest stall", stalled_longest);
  endtask
