`include "gct_assert.svh"

module gct_format_emit
  import gct_pkg::*;
#(
    localparam int unsigned OutPageW = $clog2(OutPages),
    localparam int unsigned OutWordW = $clog2(OutWords),
    localparam int unsigned OutAddrW = $clog2(OutPages * OutWords)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                claim_i,
    input  logic [OutPageW-1:0] claim_page_i,
    input  logic [    EvtW-1:0] claim_event_i,
    input  logic                words_valid_i,
    input  logic [OutPageW-1:0] words_page_i,
    input  logic [OutWordW-1:0] words_last_i,
    output logic [OutPages-1:0] busy_o,
    // verilator lint_off UNUSEDSIGNAL
    // only the start and the event number of the emission window are used
    input  win_t                win_emit_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                ob_re_o,
    output logic [OutAddrW-1:0] ob_raddr_o,
    input  logic [  TrackW-1:0] ob_rdata_i,
    output logic                trk_tvalid_o,
    input  logic                trk_tready_i,
    output logic [  TrackW-1:0] trk_tdata_o,
    output logic                trk_tlast_o
);

  localparam int unsigned QueuePtrW = OutPageW;
  localparam int unsigned StreamDepth = 4;
  localparam int unsigned StreamPtrW = $clog2(StreamDepth);
  localparam int unsigned HoldW = $clog2(EmitLead);

  // page table
  logic [OutPages-1:0]               busy_q;
  logic [OutPages-1:0][    EvtW-1:0] owner_q;
  logic [OutPages-1:0][OutWordW-1:0] last_q;

  // stream buffer
  typedef struct packed {
    logic [TrackW-1:0]   data;
    logic [OutPageW-1:0] page;
    logic [OutWordW-1:0] word;
    logic                last;
  } beat_t;

  beat_t                  stream_q     [StreamDepth];
  logic  [StreamPtrW-1:0] s_wr_q;
  logic  [StreamPtrW-1:0] s_rd_q;
  logic  [  StreamPtrW:0] s_count_q;
  beat_t                  head;
  logic                   accept;
  logic                   release_page;

  always_comb begin
    head         = stream_q[s_rd_q];
    accept       = trk_tvalid_o && trk_tready_i;
    release_page = accept && head.last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      owner_q <= '0;
      last_q  <= '0;
    end else begin
      for (int p = 0; p < OutPages; p++) begin
        if (release_page && head.page == OutPageW'(p)) begin
          busy_q[p] <= 1'b0;
        end
        if (claim_i && claim_page_i == OutPageW'(p)) begin
          busy_q[p]  <= 1'b1;
          owner_q[p] <= claim_event_i;
        end
        if (words_valid_i && words_page_i == OutPageW'(p)) begin
          last_q[p] <= words_last_i;
        end
      end
    end
  end

  assign busy_o = busy_q;

  // events in emission order
  logic [ OutPageW-1:0]               emit_page;
  logic                               emit_push;
  logic [ OutPages-1:0][OutPageW-1:0] queue_q;
  logic [QueuePtrW-1:0]               q_wr_q;
  logic [QueuePtrW-1:0]               q_rd_q;
  logic [  QueuePtrW:0]               q_count_q;
  logic                               q_pop;

  assign emit_page = win_emit_i.desc.number[OutPageW-1:0];
  assign emit_push = win_emit_i.start && busy_q[emit_page]
                     && owner_q[emit_page] == win_emit_i.desc.number;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q   <= '0;
      q_wr_q    <= '0;
      q_rd_q    <= '0;
      q_count_q <= '0;
    end else begin
      if (emit_push) begin
        queue_q[q_wr_q] <= emit_page;
        q_wr_q          <= q_wr_q + 1'b1;
      end
      if (q_pop) begin
        q_rd_q <= q_rd_q + 1'b1;
      end
      q_count_q <= q_count_q + (QueuePtrW + 1)'(emit_push) - (QueuePtrW + 1)'(q_pop);
    end
  end

  // the newest header waits for the emission lead
  logic [   HoldW-1:0] hold_d;
  logic [   HoldW-1:0] hold_q;
  logic [OutPageW-1:0] hold_page_d;
  logic [OutPageW-1:0] hold_page_q;

  always_comb begin
    hold_d      = hold_q;
    hold_page_d = hold_page_q;
    if (emit_push) begin
      hold_d      = HoldW'(EmitLead - 1);
      hold_page_d = emit_page;
    end else if (hold_q != '0) begin
      hold_d = hold_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= '0;
      hold_page_q <= '0;
    end else begin
      hold_q      <= hold_d;
      hold_page_q <= hold_page_d;
    end
  end

  // page reader
  logic                cur_valid_q;
  logic [OutPageW-1:0] cur_page_q;
  logic [OutAddrW-1:0] cur_base_q;
  logic [OutWordW-1:0] cur_word_q;
  logic [OutWordW-1:0] cur_last_q;
  logic                issue;
  logic                issue_last;
  logic [OutPageW-1:0] next_page;
  logic                inflight_q;
  logic [OutPageW-1:0] fl_page_q;
  logic [OutWordW-1:0] fl_word_q;
  logic                fl_last_q;

  always_comb begin
    issue      = cur_valid_q && (32'(s_count_q) + 32'(inflight_q) < StreamDepth);
    issue_last = issue && cur_word_q == cur_last_q;
    q_pop      = (!cur_valid_q || issue_last) && q_count_q != '0;
    next_page  = queue_q[q_rd_q];
    ob_re_o    = issue;
    ob_raddr_o = cur_base_q + OutAddrW'(cur_word_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_page_q  <= '0;
      cur_base_q  <= '0;
      cur_word_q  <= '0;
      cur_last_q  <= '0;
      inflight_q  <= 1'b0;
    end else begin
      if (q_pop) begin
        cur_valid_q <= 1'b1;
        cur_page_q  <= next_page;
        cur_base_q  <= OutAddrW'(next_page * OutWords);
        cur_word_q  <= '0;
        cur_last_q  <= last_q[next_page];
      end else if (issue_last) begin
        cur_valid_q <= 1'b0;
      end else if (issue) begin
        cur_word_q <= cur_word_q + 1'b1;
      end
      inflight_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    fl_page_q <= cur_page_q;
    fl_word_q <= cur_word_q;
    fl_last_q <= issue_last;
  end

  // stream buffer and handshake
  logic [StreamPtrW-1:0] s_rd_d;
  logic [  StreamPtrW:0] s_count_d;

  assign s_rd_d    = s_rd_q + StreamPtrW'(accept);
  assign s_count_d = s_count_q + (StreamPtrW + 1)'(inflight_q) - (StreamPtrW + 1)'(accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_wr_q    <= '0;
      s_rd_q    <= '0;
      s_count_q <= '0;
    end else begin
      s_wr_q    <= s_wr_q + StreamPtrW'(inflight_q);
      s_rd_q    <= s_rd_d;
      s_count_q <= s_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inflight_q) begin
      stream_q[s_wr_q] <= '{
          data: ob_rdata_i,
          page: fl_page_q,
          word: fl_word_q,
          last: fl_last_q
      };
    end
  end

  // Stream outputs, registered from the head of the next cycle. A word written in this
  // cycle is taken straight from the buffer read when it becomes the head.
  beat_t head_d;
  logic held;
  logic held_d;
  logic valid_d;
  logic out_valid_q;
  logic out_last_q;
  logic [TrackW-1:0] out_data_q;

  always_comb begin
    head_d = stream_q[s_rd_d];
    if (inflight_q && s_wr_q == s_rd_d) begin
      head_d = '{data: ob_rdata_i, page: fl_page_q, word: fl_word_q, last: fl_last_q};
    end
    held    = head.word == '0 && head.page == hold_page_q && hold_q != '0;
    held_d  = head_d.word == '0 && head_d.page == hold_page_d && hold_d != '0;
    valid_d = s_count_d != '0 && !held_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      out_valid_q <= valid_d;
      // the stream buffer is not reset, so last is gated to stay known while nothing is valid
      out_last_q  <= valid_d && head_d.last;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q <= head_d.data;
  end

  assign trk_tvalid_o = out_valid_q;
  assign trk_tdata_o  = out_data_q;
  assign trk_tlast_o  = out_last_q;

  // word order on the stream
  logic [OutWordW-1:0] expect_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_word_q <= '0;
    end else if (accept) begin
      expect_word_q <= head.last ? '0 : expect_word_q + 1'b1;
    end
  end

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT_INIT(lead_covers_fetch, EmitLead >= 4)
  `GCT_ASSERT(tvalid_held_until_ready, trk_tvalid_o && !trk_tready_i |=> trk_tvalid_o)
  `GCT_ASSERT(tdata_stable_while_stalled, trk_tvalid_o && !trk_tready_i |=> $stable(trk_tdata_o)
                                          && $stable(trk_tlast_o))
  `GCT_ASSERT(claim_free_page, claim_i |-> !busy_q[claim_page_i])
  `GCT_ASSERT(read_owned_page, ob_re_o |-> busy_q[cur_page_q])
  `GCT_ASSERT(send_owned_page, trk_tvalid_o |-> busy_q[head.page])
  `GCT_ASSERT(words_in_order, accept |-> head.word == expect_word_q)
  `GCT_ASSERT(last_word_is_last, accept |-> head.last == (head.word == last_q[head.page]))
  `GCT_ASSERT(queue_no_overflow, emit_push |-> 32'(q_count_q) < OutPages)
  `GCT_ASSERT(stream_no_overflow, 32'(s_count_q) <= StreamDepth)
  `GCT_ASSERT(output_valid, trk_tvalid_o == (s_count_q != '0 && !held))
  `GCT_ASSERT(output_word, trk_tvalid_o |-> trk_tdata_o == head.data && trk_tlast_o == head.last)
  // verilator lint_on SYNCASYNCNET

endmodule
