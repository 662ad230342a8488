`include "gct_assert.svh"

module gct_spy
  import gct_pkg::*;
#(
    localparam int unsigned OutPageW = $clog2(OutPages),
    localparam int unsigned OutAddrW = $clog2(OutPages * OutWords)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // links
    input stub_word_t [NumLinks-1:0]           link_stub_i,
    input logic       [NumLinks-1:0]           link_stub_valid_i,
    input logic       [NumLinks-1:0][CrcW-1:0] link_frame_i,
    input logic       [NumLinks-1:0]           link_frame_valid_i,
    input logic       [NumLinks-1:0]           link_frame_kind_i,
    input logic       [NumLinks-1:0]           link_enable_i,

    // registers
    input  spy_cause_t                 select_i,
    input  logic       [     TagW-1:0] tag_i,
    input  logic       [SpyEveryW-1:0] every_i,
    input  logic                       restart_i,
    output logic                       busy_o,
    output logic       [     EvtW-1:0] kept_event_o,

    // schedule
    // verilator lint_off UNUSEDSIGNAL
    // the spy uses a few fields of each descriptor
    input win_t win_unpack_i,
    input win_t win_route_i,
    input win_t win_format_i,
    // verilator lint_on UNUSEDSIGNAL

    // output buffer writes of the formatter
    input logic                ob_we_i,
    input logic [OutAddrW-1:0] ob_waddr_i,
    input logic [  TrackW-1:0] ob_wdata_i,
    input logic [OutPageW-1:0] ob_wpage_i,

    // readout record of every event
    input logic                rec_valid_i,
    input logic [ReadoutW-1:0] rec_i      [ReadoutRecordWords],

    // segment stream
    output logic                seg_valid_o,
    input  logic                seg_pop_i,
    output logic [ReadoutW-1:0] seg_data_o,
    output logic                seg_last_o,
    output logic                seg_end_o,
    input  logic                seg_done_i,

    // counter strobes
    output logic sent_o,
    output logic busy_drop_o,
    output logic size_drop_o
);

  localparam int unsigned ConfigDelay = LinkDelay;
  localparam int unsigned TableDepth = 16;
  localparam int unsigned TableW = $clog2(TableDepth);
  localparam int unsigned PtrW = 7;
  localparam int unsigned MapCountW = $clog2(SlotCycles + 1);
  localparam int unsigned MapW = CycleW + 2 * NumLinks;
  localparam int unsigned LinkIdxW = $clog2(NumLinks);
  localparam int unsigned TrackIdxW = $clog2(MaxTracks);
  localparam int unsigned WordIdxW = $clog2(OutWords);
  localparam int unsigned CountW = SpyEveryW + 1;

  typedef struct packed {
    spy_cause_t           select;
    logic [TagW-1:0]      tag;
    logic [SpyEveryW-1:0] every;
    logic                 restart;
  } config_t;

  typedef struct packed {
    spy_cause_t rules;
    logic       tag_hit;
    logic       every_hit;
  } entry_t;

  // register values, delayed like the link words so that the start strobe sees cycle 0
  config_t config_q[ConfigDelay];
  config_t cfg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < ConfigDelay; k++) begin
        config_q[k] <= '0;
      end
    end else begin
      config_q[0] <= '{select: select_i, tag: tag_i, every: every_i, restart: restart_i};
      for (int k = 1; k < ConfigDelay; k++) begin
        config_q[k] <= config_q[k-1];
      end
    end
  end

  assign cfg = config_q[ConfigDelay-1];

  // every nth event
  logic [SpyEveryW-1:0] every_count_q;
  logic [SpyEveryW-1:0] every_base;
  logic [   CountW-1:0] every_next;
  logic                 every_hit;
  logic                 start;
  logic [     EvtW-1:0] start_event;

  assign start       = win_unpack_i.start;
  assign start_event = win_unpack_i.desc.number;

  // a restart in the same cycle as a start came from a write that completed before cycle 0
  assign every_base  = cfg.restart ? '0 : every_count_q;
  assign every_next  = CountW'(every_base) + 1'b1;
  assign every_hit   = cfg.select.every && cfg.every != '0 && every_next == CountW'(cfg.every);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      every_count_q <= '0;
    end else if (start) begin
      if (every_hit) begin
        every_count_q <= '0;
      end else if (every_base != '1) begin
        every_count_q <= every_next[SpyEveryW-1:0];
      end else begin
        every_count_q <= every_base;
      end
    end else begin
      every_count_q <= every_base;
    end
  end

  // per-event selection state, kept until the late decision
  entry_t table_q[TableDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < TableDepth; e++) begin
        table_q[e] <= '0;
      end
    end else if (start) begin
      table_q[start_event[TableW-1:0]] <= '{
          rules: cfg.select,
          tag_hit: win_unpack_i.desc.tag == cfg.tag,
          every_hit: every_hit
      };
    end
  end

  function automatic spy_cause_t early_cause(input entry_t entry,
                                             input logic [NumLinks-1:0] link_err);
    spy_cause_t cause;
    cause.tag        = entry.rules.tag && entry.tag_hit;
    cause.every      = entry.every_hit;
    cause.link_error = entry.rules.link_error && link_err != '0;
    cause.truncation = 1'b0;
    return cause;
  endfunction

  // raw capture
  logic                    busy_q;
  logic [        EvtW-1:0] slot_event     [2];
  logic                    slot_clean     [2];
  logic [SpyRawCountW-1:0] slot_words     [2];
  logic [   MapCountW-1:0] slot_maps      [2];
  logic [        PtrW-1:0] slot_map_base  [2];
  logic [        PtrW-1:0] slot_stub_base [2] [NumLinks];
  logic [        PtrW-1:0] slot_frame_base[2] [NumLinks];
  logic                    map_re;
  logic [        PtrW-1:0] map_raddr;
  logic [        MapW-1:0] map_rdata;
  logic                    link_re;
  logic                    link_is_frame;
  logic [    LinkIdxW-1:0] link;
  logic [        PtrW-1:0] link_raddr;
  logic [    ReadoutW-1:0] link_rdata;

  gct_spy_capture u_capture (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_stub_i       (link_stub_i),
      .link_stub_valid_i (link_stub_valid_i),
      .link_frame_i      (link_frame_i),
      .link_frame_valid_i(link_frame_valid_i),
      .link_frame_kind_i (link_frame_kind_i),
      .link_enable_i     (link_enable_i),
      .start_i           (start),
      .start_event_i     (start_event),
      .busy_i            (busy_q),
      .slot_event_o      (slot_event),
      .slot_clean_o      (slot_clean),
      .slot_words_o      (slot_words),
      .slot_maps_o       (slot_maps),
      .slot_map_base_o   (slot_map_base),
      .slot_stub_base_o  (slot_stub_base),
      .slot_frame_base_o (slot_frame_base),
      .map_re_i          (map_re),
      .map_raddr_i       (map_raddr),
      .map_rdata_o       (map_rdata),
      .link_re_i         (link_re),
      .link_is_frame_i   (link_is_frame),
      .link_i            (link),
      .link_raddr_i      (link_raddr),
      .link_rdata_o      (link_rdata)
  );

  // early decision
  logic       early;
  logic       early_slot;
  entry_t     early_entry;
  spy_cause_t early_sel;
  logic       early_clean;
  logic       early_fits;
  logic       early_keep;
  logic       early_size_drop;
  logic       early_busy_drop;

  assign early = win_route_i.start;
  assign early_slot = win_route_i.desc.number[0];
  assign early_entry = table_q[win_route_i.desc.number[TableW-1:0]];
  assign early_sel = early_cause(early_entry, win_route_i.desc.link_err);

  // a record that ends in the cycle of the decision still counts as busy
  assign early_clean = slot_clean[early_slot] && !busy_q
                     && slot_event[early_slot] == win_route_i.desc.number;
  assign early_fits = 32'(slot_words[early_slot]) <= SpyRawMax;
  assign early_keep = early && early_sel != '0 && early_clean && early_fits;
  assign early_size_drop = early && early_sel != '0 && early_clean && !early_fits;
  assign early_busy_drop = early && early_sel != '0 && !early_clean;

  // late decision, resolved when the readout record of the event is written
  logic                     late_pending_q;
  logic          [EvtW-1:0] late_event_q;
  logic                     late_free_q;
  logic                     late_own_q;
  logic                     late_rule_q;
  spy_cause_t               late_cause_q;
  entry_t                   late_entry;
  readout_head_t            rec_head;
  logic                     rec_page_drop;
  logic                     resolve;
  logic                     late_hit;
  logic                     late_keep;
  logic                     late_busy_drop;
  spy_cause_t               record_cause;

  assign late_entry = table_q[win_format_i.desc.number[TableW-1:0]];
  assign rec_head = readout_head_t'(rec_i[0]);
  assign rec_page_drop = rec_i[ReadoutRecordWords-1][0];
  assign resolve = rec_valid_i && late_pending_q && rec_head.number == late_event_q;
  assign late_hit = late_rule_q && (rec_head.flags != '0 || rec_page_drop);
  assign late_keep = resolve && !late_own_q && late_hit && late_free_q;
  assign late_busy_drop = resolve && !late_own_q && late_hit && !late_free_q;

  // the spy takes the number, count, tag and flags of the readout record
  logic unused_rec;
  assign unused_rec = ^{rec_head.kind, rec_head.link_err, rec_head.spare};

  always_comb begin
    record_cause            = late_cause_q;
    record_cause.truncation = late_hit;
  end

  // kept record
  logic                          kept_raw_q;
  logic       [        EvtW-1:0] kept_event_q;
  logic       [SpyRawCountW-1:0] kept_words_q;
  logic       [   MapCountW-1:0] kept_maps_q;
  logic       [        PtrW-1:0] kept_map_base_q;
  logic       [        PtrW-1:0] kept_stub_base_q [          NumLinks];
  logic       [        PtrW-1:0] kept_frame_base_q[          NumLinks];
  logic                          load_q;
  logic       [        EvtW-1:0] status_event_q;
  logic                          tracks_q;
  logic       [             6:0] count_q;
  logic       [        TagW-1:0] tag_q;
  spy_cause_t                    cause_q;
  logic       [    ReadoutW-1:0] rec_q            [ReadoutRecordWords];

  // a record kept early and not yet ready, whose own late decision comes at its format window
  logic                          kept_open;
  logic                          kept_loaded_q;

  assign kept_open = busy_q && !kept_loaded_q && kept_event_q == win_format_i.desc.number;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      status_event_q  <= '0;
      kept_loaded_q   <= 1'b0;
      kept_raw_q      <= 1'b0;
      kept_event_q    <= '0;
      kept_words_q    <= '0;
      kept_maps_q     <= '0;
      kept_map_base_q <= '0;
      late_pending_q  <= 1'b0;
      late_event_q    <= '0;
      late_free_q     <= 1'b0;
      late_own_q      <= 1'b0;
      late_rule_q     <= 1'b0;
      late_cause_q    <= '0;
      load_q          <= 1'b0;
      tracks_q        <= 1'b0;
      count_q         <= '0;
      tag_q           <= '0;
      cause_q         <= '0;
      for (int l = 0; l < NumLinks; l++) begin
        kept_stub_base_q[l]  <= '0;
        kept_frame_base_q[l] <= '0;
      end
      for (int w = 0; w < ReadoutRecordWords; w++) begin
        rec_q[w] <= '0;
      end
    end else begin
      if (seg_done_i) begin
        busy_q         <= 1'b0;
        status_event_q <= '0;
        kept_loaded_q  <= 1'b0;
      end

      if (early_keep) begin
        busy_q            <= 1'b1;
        status_event_q    <= win_route_i.desc.number;
        kept_raw_q        <= 1'b1;
        kept_event_q      <= win_route_i.desc.number;
        kept_words_q      <= slot_words[early_slot];
        kept_maps_q       <= slot_maps[early_slot];
        kept_map_base_q   <= slot_map_base[early_slot];
        kept_stub_base_q  <= slot_stub_base[early_slot];
        kept_frame_base_q <= slot_frame_base[early_slot];
      end

      if (win_format_i.start) begin
        late_pending_q <= 1'b1;
        late_event_q   <= win_format_i.desc.number;
        late_free_q    <= !busy_q;
        late_own_q     <= kept_open;
        late_rule_q    <= late_entry.rules.truncation;
        late_cause_q   <= early_cause(late_entry, win_format_i.desc.link_err);
      end else if (resolve) begin
        late_pending_q <= 1'b0;
      end

      if (late_keep) begin
        busy_q         <= 1'b1;
        status_event_q <= late_event_q;
        kept_raw_q     <= 1'b0;
        kept_event_q   <= late_event_q;
      end

      // the record is ready with its readout record
      load_q <= resolve && (late_own_q || late_keep);
      if (load_q) begin
        kept_loaded_q <= 1'b1;
      end
      if (resolve && (late_own_q || late_keep)) begin
        tracks_q <= !rec_page_drop;
        count_q  <= 7'(rec_head.count);
        tag_q    <= rec_head.tag;
        cause_q  <= record_cause;
        rec_q    <= rec_i;
      end
    end
  end

  // track section, written by the formatter in any order
  logic                ob_we_q;
  logic [OutAddrW-1:0] ob_waddr_q;
  logic [  TrackW-1:0] ob_wdata_q;
  logic [OutPageW-1:0] ob_wpage_q;
  logic                track_on_q;
  logic                track_latest_q;
  logic [OutPageW-1:0] track_page_q;
  logic [  TrackW-1:0] header_q;
  logic                header_done_q;
  logic [WordIdxW-1:0] track_done_q;
  logic [WordIdxW-1:0] word_index;
  logic                page_we;
  logic                track_we;
  logic                header_we;
  logic                track_ready;
  logic                track_full;
  logic                track_take;
  logic                track_keep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ob_we_q <= 1'b0;
    end else begin
      ob_we_q <= ob_we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ob_waddr_q <= ob_waddr_i;
    ob_wdata_q <= ob_wdata_i;
    ob_wpage_q <= ob_wpage_i;
  end

  assign word_index = WordIdxW'(ob_waddr_q - OutAddrW'(ob_wpage_q) * OutAddrW'(OutWords));
  assign track_ready = header_done_q && track_done_q == WordIdxW'(count_q);
  assign track_full = kept_loaded_q && track_ready;
  assign page_we = track_on_q && !track_full && ob_we_q && ob_wpage_q == track_page_q;
  assign header_we = page_we && word_index == '0;
  assign track_we = page_we && word_index != '0;
  assign track_take = !busy_q || kept_open;

  // the record of the latest window start keeps its page when it is kept with a track section
  assign track_keep = (late_own_q || late_keep) && !rec_page_drop;

  // The formatter can write the last track word of an event well into the next event's
  // window, so the page is followed until the kept record holds the header and as many track
  // words as its readout record counts. A record that waits on a stalled stream then takes no
  // word of the event that reuses the page.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_on_q     <= 1'b0;
      track_latest_q <= 1'b0;
      track_page_q   <= '0;
      header_done_q  <= 1'b0;
      track_done_q   <= '0;
    end else if (win_format_i.start && track_take) begin
      track_on_q     <= 1'b1;
      track_latest_q <= 1'b1;
      track_page_q   <= win_format_i.desc.number[OutPageW-1:0];
      header_done_q  <= 1'b0;
      track_done_q   <= '0;
    end else begin
      if (win_format_i.start) begin
        track_latest_q <= 1'b0;
      end
      if (track_full || (resolve && track_latest_q && !track_keep)) begin
        track_on_q <= 1'b0;
      end
      if (header_we) begin
        header_done_q <= 1'b1;
      end
      if (track_we) begin
        track_done_q <= track_done_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_we) begin
      header_q <= ob_wdata_q;
    end
  end

  logic                 trk_re;
  logic [TrackIdxW-1:0] trk_raddr;
  logic [   TrackW-1:0] trk_rdata;

  gct_ram_1r1w #(
      .Width     (TrackW),
      .Depth     (MaxTracks),
      .MacroDepth(MaxTracks),
      .MacroWidth(ReadoutW)
  ) u_tracks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (track_we),
      .waddr_i(TrackIdxW'(word_index - 1'b1)),
      .wdata_i(ob_wdata_q),
      .re_i   (trk_re),
      .raddr_i(trk_raddr),
      .rdata_o(trk_rdata)
  );

  gct_spy_send u_send (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         (load_q),
      .raw_i          (kept_raw_q),
      .raw_words_i    (kept_words_q),
      .maps_i         (kept_maps_q),
      .map_base_i     (kept_map_base_q),
      .stub_base_i    (kept_stub_base_q),
      .frame_base_i   (kept_frame_base_q),
      .tracks_i       (tracks_q),
      .count_i        (count_q),
      .tag_i          (tag_q),
      .event_i        (kept_event_q),
      .cause_i        (cause_q),
      .rec_i          (rec_q),
      .map_re_o       (map_re),
      .map_raddr_o    (map_raddr),
      .map_rdata_i    (map_rdata),
      .link_re_o      (link_re),
      .link_is_frame_o(link_is_frame),
      .link_o         (link),
      .link_raddr_o   (link_raddr),
      .link_rdata_i   (link_rdata),
      .header_i       (header_q),
      .track_ready_i  (track_ready),
      .trk_re_o       (trk_re),
      .trk_raddr_o    (trk_raddr),
      .trk_rdata_i    (trk_rdata),
      .seg_valid_o    (seg_valid_o),
      .seg_pop_i      (seg_pop_i),
      .seg_data_o     (seg_data_o),
      .seg_last_o     (seg_last_o),
      .seg_end_o      (seg_end_o)
  );

  assign busy_o       = busy_q;
  assign kept_event_o = status_event_q;
  assign sent_o       = seg_done_i;
  assign busy_drop_o  = early_busy_drop || late_busy_drop;
  assign size_drop_o  = early_size_drop;

  `GCT_ASSERT(decisions_apart, !(early && resolve))
  `GCT_ASSERT(late_resolved_before_early, early |-> !late_pending_q)
  `GCT_ASSERT(done_while_busy, seg_done_i |-> busy_q)
  `GCT_ASSERT(keep_while_free, early_keep || late_keep |-> !busy_q)
  `GCT_ASSERT(kept_record_fits, early_keep |-> 32'(slot_words[early_slot]) <= SpyRawMax)
  `GCT_ASSERT(track_words_bounded, track_we |-> 32'(word_index) <= MaxTracks)
  `GCT_ASSERT(kept_page_followed,
              load_q && tracks_q |-> track_on_q && track_page_q == kept_event_q[OutPageW-1:0])
  `GCT_ASSERT(
      followed_page_not_reused,
      win_format_i.start && track_on_q |-> win_format_i.desc.number[OutPageW-1:0] != track_page_q)

`ifndef SYNTHESIS
  // cycles from the window start of the followed event to the copy of a write
  localparam int unsigned FormatWriteMax = 104;
  localparam int unsigned AgeW = $clog2(FormatWriteMax + 3);

  logic [AgeW-1:0] track_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_age_q <= '0;
    end else if (win_format_i.start && track_take) begin
      track_age_q <= AgeW'(1);
    end else if (32'(track_age_q) <= FormatWriteMax + 1) begin
      track_age_q <= track_age_q + 1'b1;
    end
  end

  `GCT_ASSERT(format_write_in_time,
              header_we || track_we |-> 32'(track_age_q) <= FormatWriteMax + 1)
  `GCT_ASSERT(
      no_word_past_count,
      !(ob_we_q && ob_wpage_q == track_page_q && track_full && 32'(track_age_q) <= FormatWriteMax + 1))
`endif

endmodule
