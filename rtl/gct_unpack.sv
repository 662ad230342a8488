`include "gct_assert.svh"

module gct_unpack
  import gct_pkg::*;
  import gct_crc_pkg::FrameW;
#(
    // verilator lint_off VARHIDDEN
    // reduced sizes for unit tests override the package value
    parameter int unsigned NumLinks = gct_pkg::NumLinks
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // links
    input stub_word_t [NumLinks-1:0]             link_stub_i,
    input logic       [NumLinks-1:0]             link_stub_valid_i,
    input logic       [NumLinks-1:0][FrameW-1:0] link_frame_i,
    input logic       [NumLinks-1:0]             link_frame_valid_i,
    input logic       [NumLinks-1:0]             link_frame_kind_i,

    // control
    input  logic  [NumLinks-1:0] link_enable_i,
    input  logic  [   LinkW-1:0] align_threshold_i,
    input  win_t                 win_unpack_i,
    input  win_t                 win_route_i,
    output vote_t                vote_o,

    // link report
    output logic                 rpt_valid_o,
    output logic      [EvtW-1:0] rpt_event_o,
    output link_err_t            rpt_err_o  [NumLinks],

    // replay to the router
    output logic       [NumLinks-1:0] replay_valid_o,
    output stub_word_t                replay_stub_o [NumLinks],
    output logic       [  CycleW-1:0] replay_cycle_o
);

  // the report waits for the crc compare of a trailer in the last slot cycle
  localparam int unsigned VerdictDelay = 3;

  typedef struct packed {
    stub_word_t        stub;
    logic              stub_valid;
    logic [FrameW-1:0] frame;
    logic              frame_valid;
    logic              frame_kind;
    logic              enable;
  } link_sample_t;

  // input registers and delay line
  // The first stage feeds the vote and the last stage feeds the lanes, so a lane sees port
  // cycle t0 + c in cycle t0 + LinkDelay + c.
  link_sample_t [NumLinks-1:0] delay_q     [LinkDelay];
  logic         [   LinkW-1:0] threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < LinkDelay; s++) begin
        delay_q[s] <= '0;
      end
      threshold_q <= '0;
    end else begin
      for (int l = 0; l < NumLinks; l++) begin
        delay_q[0][l] <= '{
            stub: link_stub_i[l],
            stub_valid: link_stub_valid_i[l],
            frame: link_frame_i[l],
            frame_valid: link_frame_valid_i[l],
            frame_kind: link_frame_kind_i[l],
            enable: link_enable_i[l]
        };
      end
      for (int s = 1; s < LinkDelay; s++) begin
        delay_q[s] <= delay_q[s-1];
      end
      threshold_q <= align_threshold_i;
    end
  end

  // vote
  logic [NumLinks-1:0]           vote_header;
  logic [NumLinks-1:0][TagW-1:0] vote_tag;

  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      vote_header[l] = delay_q[0][l].enable && delay_q[0][l].frame_valid
                    && delay_q[0][l].frame_kind == FRAME_HEADER;
      vote_tag[l] = delay_q[0][l].frame[TagW-1:0];
    end
  end

  gct_vote #(
      .NumLinks(NumLinks)
  ) u_vote (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .header_i   (vote_header),
      .tag_i      (vote_tag),
      .threshold_i(threshold_q),
      .vote_o     (vote_o)
  );

  // slot position, shared by the lanes
  logic              slot_active;
  logic              slot_first;
  logic              slot_last;
  logic [CycleW-1:0] slot_cycle;
  logic [  EvtW-1:0] slot_number;
  logic [  TagW-1:0] slot_tag;

  logic              slot_active_q;
  logic [CycleW-1:0] slot_cycle_q;
  logic [  EvtW-1:0] slot_number_q;
  logic [  TagW-1:0] slot_tag_q;

  assign slot_first  = win_unpack_i.start;
  assign slot_active = slot_first || slot_active_q;
  assign slot_cycle  = slot_first ? '0 : slot_cycle_q;
  assign slot_number = slot_first ? win_unpack_i.desc.number : slot_number_q;
  assign slot_tag    = slot_first ? win_unpack_i.desc.tag : slot_tag_q;
  assign slot_last   = slot_active && 32'(slot_cycle) == SlotCycles - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_active_q <= 1'b0;
      slot_cycle_q  <= '0;
      slot_number_q <= '0;
      slot_tag_q    <= '0;
    end else if (slot_active) begin
      slot_active_q <= !slot_last;
      slot_cycle_q  <= slot_cycle + CycleW'(1);
      slot_number_q <= slot_number;
      slot_tag_q    <= slot_tag;
    end
  end

  // replay read position
  // The buffers are read one cycle ahead of the position, from its next value, so that the
  // stub can be registered at the lane output without adding to the replay latency.
  logic              rd_active_d;
  logic              rd_active_q;
  logic              rd_page_d;
  logic              rd_page_q;
  logic [CycleW-1:0] rd_cycle_d;
  logic [CycleW-1:0] rd_cycle_q;
  logic [CycleW-1:0] replay_cycle_q;

  always_comb begin
    rd_active_d = rd_active_q;
    rd_page_d   = rd_page_q;
    rd_cycle_d  = rd_cycle_q;
    if (win_route_i.start) begin
      rd_active_d = 1'b1;
      rd_page_d   = win_route_i.desc.number[0];
      rd_cycle_d  = '0;
    end else if (rd_active_q) begin
      rd_active_d = 32'(rd_cycle_q) != SlotCycles - 1;
      rd_cycle_d  = rd_cycle_q + CycleW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q    <= 1'b0;
      rd_page_q      <= 1'b0;
      rd_cycle_q     <= '0;
      replay_cycle_q <= '0;
    end else begin
      rd_active_q    <= rd_active_d;
      rd_page_q      <= rd_page_d;
      rd_cycle_q     <= rd_cycle_d;
      replay_cycle_q <= rd_cycle_q;
    end
  end

  assign replay_cycle_o = replay_cycle_q;

  // lanes
  for (genvar l = 0; l < NumLinks; l++) begin : gen_lane
    gct_link_lane u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .stub_i        (delay_q[LinkDelay-1][l].stub),
        .stub_valid_i  (delay_q[LinkDelay-1][l].stub_valid),
        .frame_i       (delay_q[LinkDelay-1][l].frame),
        .frame_valid_i (delay_q[LinkDelay-1][l].frame_valid),
        .frame_kind_i  (delay_q[LinkDelay-1][l].frame_kind),
        .enable_i      (delay_q[LinkDelay-1][l].enable),
        .slot_active_i (slot_active),
        .slot_first_i  (slot_first),
        .slot_last_i   (slot_last),
        .slot_cycle_i  (slot_cycle),
        .slot_page_i   (slot_number[0]),
        .slot_tag_i    (slot_tag),
        .err_o         (rpt_err_o[l]),
        .buf_re_i      (rd_active_d),
        .buf_page_i    (rd_page_d),
        .buf_cycle_i   (rd_cycle_d),
        .rd_en_i       (rd_active_q),
        .rd_page_i     (rd_page_q),
        .rd_cycle_i    (rd_cycle_q),
        .replay_valid_o(replay_valid_o[l]),
        .replay_stub_o (replay_stub_o[l])
    );
  end

  // report, timed to the lane verdicts
  logic [VerdictDelay-1:0] rpt_valid_q;
  logic [        EvtW-1:0] rpt_event_q [VerdictDelay];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_valid_q <= '0;
      for (int s = 0; s < VerdictDelay; s++) begin
        rpt_event_q[s] <= '0;
      end
    end else begin
      rpt_valid_q    <= {rpt_valid_q[VerdictDelay-2:0], slot_last};
      rpt_event_q[0] <= slot_number;
      for (int s = 1; s < VerdictDelay; s++) begin
        rpt_event_q[s] <= rpt_event_q[s-1];
      end
    end
  end

  assign rpt_valid_o = rpt_valid_q[VerdictDelay-1];
  assign rpt_event_o = rpt_event_q[VerdictDelay-1];

  logic unused_desc;
  assign unused_desc = ^{win_unpack_i.desc.valid, win_unpack_i.desc.bank, win_unpack_i.desc.spy,
                         win_unpack_i.desc.link_err, win_route_i.desc};

  `GCT_ASSERT(start_between_slots, win_unpack_i.start |-> !slot_active_q)
  `GCT_ASSERT(replay_start_between_reads,
              win_route_i.start |-> !rd_active_q || 32'(rd_cycle_q) == SlotCycles - 1)
  // event n + 2 writes cycle c of the page in cycle t0 + 148 + c and the replay of event n reads
  // it in cycle t0 + 88 + c, so every address is read before it is written again
  `GCT_ASSERT(replay_reads_before_overwrite,
              slot_active && rd_active_q && slot_number[0] == rd_page_q |-> slot_cycle < rd_cycle_q)
  `GCT_COVER(page_reused_during_replay, slot_active && rd_active_q && slot_number[0] == rd_page_q)
  `GCT_ASSERT(report_after_last_cycle, rpt_valid_o |-> $past(slot_last, VerdictDelay))

endmodule
