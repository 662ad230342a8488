`include "gct_assert.svh"

module gct_spy_send
  import gct_pkg::*;
#(
    localparam int unsigned PtrW = 7,
    localparam int unsigned LinkIdxW = $clog2(NumLinks),
    localparam int unsigned MapCountW = $clog2(SlotCycles + 1),
    localparam int unsigned MapW = CycleW + 2 * NumLinks,
    localparam int unsigned TrackIdxW = $clog2(MaxTracks),
    localparam int unsigned RecordW = $clog2(SpyBufferWords + 1)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // record, loaded when it is ready
    input logic                          load_i,
    input logic                          raw_i,
    input logic       [SpyRawCountW-1:0] raw_words_i,
    input logic       [   MapCountW-1:0] maps_i,
    input logic       [        PtrW-1:0] map_base_i,
    input logic       [        PtrW-1:0] stub_base_i [          NumLinks],
    input logic       [        PtrW-1:0] frame_base_i[          NumLinks],
    input logic                          tracks_i,
    input logic       [             6:0] count_i,
    input logic       [        TagW-1:0] tag_i,
    input logic       [        EvtW-1:0] event_i,
    input spy_cause_t                    cause_i,
    input logic       [    ReadoutW-1:0] rec_i       [ReadoutRecordWords],

    // raw stores
    output logic                map_re_o,
    output logic [    PtrW-1:0] map_raddr_o,
    input  logic [    MapW-1:0] map_rdata_i,
    output logic                link_re_o,
    output logic                link_is_frame_o,
    output logic [LinkIdxW-1:0] link_o,
    output logic [    PtrW-1:0] link_raddr_o,
    input  logic [ReadoutW-1:0] link_rdata_i,

    // track section
    input  logic [   TrackW-1:0] header_i,
    input  logic                 track_ready_i,
    output logic                 trk_re_o,
    output logic [TrackIdxW-1:0] trk_raddr_o,
    input  logic [   TrackW-1:0] trk_rdata_i,

    // segment stream
    output logic                seg_valid_o,
    input  logic                seg_pop_i,
    output logic [ReadoutW-1:0] seg_data_o,
    output logic                seg_last_o,
    output logic                seg_end_o
);

  localparam int unsigned SegBodyWords = SpySegmentWords - 1;
  localparam int unsigned SegW = $clog2(SpySegmentWords);
  localparam int unsigned SegNumW = 6;
  localparam int unsigned TrackWordW = $clog2(2 * OutWords + 1);
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueW = $clog2(QueueDepth + 1);

  typedef enum logic [1:0] {
    SRC_DIRECT,
    SRC_LINK,
    SRC_TRACK,
    SRC_HEADER
  } source_e;

  // record registers
  logic                          raw_q;
  logic       [SpyRawCountW-1:0] raw_words_q;
  logic                          tracks_q;
  logic       [             6:0] count_q;
  logic       [        TagW-1:0] tag_q;
  logic       [        EvtW-1:0] event_q;
  spy_cause_t                    cause_q;
  logic       [    ReadoutW-1:0] rec_q         [ReadoutRecordWords];

  // issue state
  logic       [     RecordW-1:0] words_left_q;
  logic       [        SegW-1:0] seg_left_q;
  logic       [     SegNumW-1:0] seg_num_q;
  logic       [SpyRawCountW-1:0] raw_left_q;
  logic       [  TrackWordW-1:0] track_word_q;
  logic       [  TrackWordW-1:0] track_words_q;
  logic       [             1:0] count_word_q;
  logic       [  2*NumLinks-1:0] mask_q;
  logic       [        PtrW-1:0] stub_ptr_q    [          NumLinks];
  logic       [        PtrW-1:0] frame_ptr_q   [          NumLinks];

  // map prefetch
  logic       [        PtrW-1:0] map_ptr_q;
  logic       [   MapCountW-1:0] map_reads_q;
  logic                          map_pending_q;
  logic       [        MapW-1:0] map_fifo_q    [                 2];
  logic                          map_head_q;
  logic       [             1:0] map_count_q;

  // read stage and output queue
  logic                          p1_valid_q;
  source_e                       p1_source_q;
  logic                          p1_low_q;
  logic       [    ReadoutW-1:0] p1_direct_q;
  logic                          p1_last_q;
  logic                          p1_end_q;
  logic       [    ReadoutW-1:0] queue_data_q  [        QueueDepth];
  logic       [  QueueDepth-1:0] queue_last_q;
  logic       [  QueueDepth-1:0] queue_end_q;
  logic                          queue_head_q;
  logic       [      QueueW-1:0] queue_count_q;

  // issue decision
  logic                          room;
  logic                          issue;
  logic                          issue_seg;
  logic                          reach_tracks;
  logic                          raw_phase;
  logic                          track_phase;
  logic                          link_pick;
  logic       [  2*NumLinks-1:0] pick_onehot;
  logic       [    LinkIdxW-1:0] pick_link;
  logic                          pick_frame;
  logic                          map_pick;
  logic                          map_pop;
  logic       [        MapW-1:0] map_head;
  spy_head_t                     seg_word;
  spy_map_t                      map_word;
  logic       [    ReadoutW-1:0] direct;
  source_e                       source;
  logic                          low;
  logic                          word_last;
  logic                          word_end;

  assign room = (QueueW + 1)'(queue_count_q) + (QueueW + 1)'(p1_valid_q)
              <= (QueueW + 1)'(seg_pop_i) + (QueueW + 1)'(1);
  assign raw_phase = raw_left_q != '0;
  assign track_phase = !raw_phase && track_word_q != track_words_q;
  assign map_head = map_fifo_q[map_head_q];

  // lowest set bit, stub words ahead of framing words
  always_comb begin
    pick_onehot = mask_q & (~mask_q + 1'b1);
    pick_link   = '0;
    pick_frame  = 1'b0;
    for (int b = 0; b < 2 * NumLinks; b++) begin
      if (pick_onehot[b]) begin
        pick_link  = LinkIdxW'(b % NumLinks);
        pick_frame = b >= NumLinks;
      end
    end
  end

  // a segment waits for its first map word and for the formatter to finish the track section,
  // so that no segment has a gap
  assign reach_tracks = tracks_q && track_word_q != track_words_q && 32'(raw_left_q) < SegBodyWords;
  assign issue_seg = words_left_q != '0 && seg_left_q == '0
                   && (!raw_phase || mask_q != '0 || map_count_q != '0)
                   && (!reach_tracks || track_ready_i);
  assign link_pick = raw_phase && mask_q != '0;
  assign map_pick = raw_phase && mask_q == '0 && map_count_q != '0;
  assign issue = room && words_left_q != '0
               && (seg_left_q == '0 ? issue_seg : link_pick || map_pick || !raw_phase);
  assign map_pop = issue && !issue_seg && map_pick;

  always_comb begin
    seg_word             = '0;
    seg_word.kind        = ReadoutKindSpy;
    seg_word.tag         = tag_q;
    seg_word.number      = event_q;
    seg_word.segment     = seg_num_q;
    seg_word.last        = 32'(words_left_q) <= SegBodyWords;
    seg_word.raw         = raw_q;
    seg_word.cause       = cause_q;
    seg_word.count       = count_q;
    seg_word.raw_words   = raw_q ? raw_words_q : '0;
    seg_word.tracks      = tracks_q;

    map_word             = '0;
    map_word.cycle       = map_head[MapW-1-:CycleW];
    map_word.frame_valid = map_head[NumLinks+:NumLinks];
    map_word.stub_valid  = map_head[NumLinks-1:0];

    source               = SRC_DIRECT;
    low                  = 1'b0;
    direct               = rec_q[count_word_q];
    if (issue_seg) begin
      direct = seg_word;
    end else if (raw_phase && !link_pick) begin
      direct = map_word;
    end else if (link_pick) begin
      source = SRC_LINK;
    end else if (track_phase) begin
      source = (track_word_q[TrackWordW-1:1] == '0) ? SRC_HEADER : SRC_TRACK;
      low    = track_word_q[0];
    end

    word_last = !issue_seg && (seg_left_q == SegW'(1));
    word_end  = !issue_seg && (words_left_q == RecordW'(1));
  end

  assign link_re_o       = issue && !issue_seg && link_pick;
  assign link_is_frame_o = pick_frame;
  assign link_o          = pick_link;
  assign link_raddr_o    = pick_frame ? frame_ptr_q[pick_link] : stub_ptr_q[pick_link];
  assign trk_re_o        = issue && !issue_seg && source == SRC_TRACK;
  assign trk_raddr_o     = TrackIdxW'(track_word_q[TrackWordW-1:1] - 1'b1);

  // record state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q         <= 1'b0;
      raw_words_q   <= '0;
      tracks_q      <= 1'b0;
      count_q       <= '0;
      tag_q         <= '0;
      event_q       <= '0;
      cause_q       <= '0;
      words_left_q  <= '0;
      seg_left_q    <= '0;
      seg_num_q     <= '0;
      raw_left_q    <= '0;
      track_word_q  <= '0;
      track_words_q <= '0;
      count_word_q  <= '0;
      mask_q        <= '0;
      for (int w = 0; w < ReadoutRecordWords; w++) begin
        rec_q[w] <= '0;
      end
      for (int l = 0; l < NumLinks; l++) begin
        stub_ptr_q[l]  <= '0;
        frame_ptr_q[l] <= '0;
      end
    end else if (load_i) begin
      raw_q <= raw_i;
      raw_words_q <= raw_words_i;
      tracks_q <= tracks_i;
      count_q <= count_i;
      tag_q <= tag_i;
      event_q <= event_i;
      cause_q <= cause_i;
      words_left_q  <= RecordW'(raw_i ? raw_words_i : '0)
                     + (tracks_i ? RecordW'({count_i, 1'b0}) + RecordW'(2) : '0)
                     + RecordW'(ReadoutRecordWords);
      seg_left_q <= '0;
      seg_num_q <= '0;
      raw_left_q <= raw_i ? raw_words_i : '0;
      track_word_q <= '0;
      track_words_q <= tracks_i ? TrackWordW'({count_i, 1'b0}) + TrackWordW'(2) : '0;
      count_word_q <= '0;
      mask_q <= '0;
      rec_q <= rec_i;
      stub_ptr_q <= stub_base_i;
      frame_ptr_q <= frame_base_i;
    end else if (issue) begin
      if (issue_seg) begin
        seg_left_q <= (32'(words_left_q) > SegBodyWords) ? SegW'(SegBodyWords)
                                                         : SegW'(words_left_q);
      end else begin
        words_left_q <= words_left_q - 1'b1;
        seg_left_q   <= seg_left_q - 1'b1;
        if (seg_left_q == SegW'(1)) begin
          seg_num_q <= seg_num_q + 1'b1;
        end
        if (raw_phase) begin
          raw_left_q <= raw_left_q - 1'b1;
          if (link_pick) begin
            mask_q <= mask_q & ~pick_onehot;
            if (pick_frame) begin
              frame_ptr_q[pick_link] <= frame_ptr_q[pick_link] + 1'b1;
            end else begin
              stub_ptr_q[pick_link] <= stub_ptr_q[pick_link] + 1'b1;
            end
          end else begin
            mask_q <= map_head[2*NumLinks-1:0];
          end
        end else if (track_phase) begin
          track_word_q <= track_word_q + 1'b1;
        end else begin
          count_word_q <= count_word_q + 1'b1;
        end
      end
    end
  end

  // map words are read ahead into a two-entry fifo
  logic map_read;

  assign map_read = map_reads_q != '0 && 3'(map_count_q) + 3'(map_pending_q) <= 3'(map_pop) + 3'(1);
  assign map_re_o = map_read;
  assign map_raddr_o = map_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_ptr_q     <= '0;
      map_reads_q   <= '0;
      map_pending_q <= 1'b0;
      map_head_q    <= 1'b0;
      map_count_q   <= '0;
    end else if (load_i) begin
      map_ptr_q     <= map_base_i;
      map_reads_q   <= raw_i ? maps_i : '0;
      map_pending_q <= 1'b0;
      map_head_q    <= 1'b0;
      map_count_q   <= '0;
    end else begin
      map_pending_q <= map_read;
      if (map_read) begin
        map_ptr_q   <= map_ptr_q + 1'b1;
        map_reads_q <= map_reads_q - 1'b1;
      end
      map_head_q  <= map_head_q ^ map_pop;
      map_count_q <= map_count_q + 2'(map_pending_q) - 2'(map_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (map_pending_q) begin
      map_fifo_q[map_head_q^(map_count_q!='0)] <= map_rdata_i;
    end
  end

  // read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= issue && !load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      p1_source_q <= source;
      p1_low_q    <= low;
      p1_direct_q <= direct;
      p1_last_q   <= word_last;
      p1_end_q    <= word_end;
    end
  end

  logic [ReadoutW-1:0] p1_data;
  logic [  TrackW-1:0] p1_track;

  always_comb begin
    p1_track = (p1_source_q == SRC_HEADER) ? header_i : trk_rdata_i;
    unique case (p1_source_q)
      SRC_LINK: p1_data = link_rdata_i;
      SRC_TRACK, SRC_HEADER:
      p1_data = p1_low_q ? p1_track[ReadoutW-1:0] : p1_track[TrackW-1-:ReadoutW];
      default: p1_data = p1_direct_q;
    endcase
  end

  // output queue
  logic queue_tail;

  assign queue_tail = queue_head_q ^ (queue_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= 1'b0;
      queue_count_q <= '0;
      queue_last_q  <= '0;
      queue_end_q   <= '0;
    end else begin
      queue_head_q  <= queue_head_q ^ seg_pop_i;
      queue_count_q <= queue_count_q + QueueW'(p1_valid_q) - QueueW'(seg_pop_i);
      if (p1_valid_q) begin
        queue_last_q[queue_tail] <= p1_last_q;
        queue_end_q[queue_tail]  <= p1_end_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      queue_data_q[queue_tail] <= p1_data;
    end
  end

  assign seg_valid_o = queue_count_q != '0;
  assign seg_data_o  = queue_data_q[queue_head_q];
  assign seg_last_o  = queue_last_q[queue_head_q];
  assign seg_end_o   = queue_end_q[queue_head_q];

  `GCT_ASSERT(pop_has_word, seg_pop_i |-> seg_valid_o)
  `GCT_ASSERT(queue_bounded, queue_count_q <= QueueW'(QueueDepth))
  `GCT_ASSERT(map_fifo_bounded, map_count_q <= 2'(2))
  `GCT_ASSERT(load_while_idle, load_i |-> words_left_q == '0 && !p1_valid_q && !seg_valid_o)
  `GCT_ASSERT(map_word_has_data, map_pop |-> map_head[2*NumLinks-1:0] != '0)
  `GCT_ASSERT(raw_ends_on_link_word,
              issue && !issue_seg && raw_left_q == SpyRawCountW'(1) |-> link_pick && $countones
              (mask_q) == 1)

endmodule
