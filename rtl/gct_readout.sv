`include "gct_assert.svh"

module gct_readout
  import gct_pkg::*;
(
    input  logic                clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input  logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                rec_valid_i,
    input  logic [ReadoutW-1:0] rec_i      [ReadoutRecordWords],
    output logic                written_o,
    output logic                dropped_o,

    // spy segments
    input  logic                spy_valid_i,
    output logic                spy_pop_o,
    input  logic [ReadoutW-1:0] spy_data_i,
    input  logic                spy_last_i,
    input  logic                spy_end_i,
    output logic                spy_done_o,

    output logic                ro_tvalid_o,
    input  logic                ro_tready_i,
    output logic [ReadoutW-1:0] ro_tdata_o,
    output logic                ro_tlast_o
);

  localparam int unsigned Depth = ReadoutFifoWords;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned UsedW = PtrW + 1;
  localparam int unsigned WordW = $clog2(ReadoutRecordWords);
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueW = $clog2(QueueDepth + 1);
  localparam logic [UsedW-1:0] RecordWords = UsedW'(ReadoutRecordWords);
  localparam logic [UsedW-1:0] AcceptLimit = UsedW'(Depth - ReadoutRecordWords);
  localparam logic [WordW-1:0] LastWord = WordW'(ReadoutRecordWords - 1);

  // words reserved by accepted records and not yet taken by the stream
  logic [     UsedW-1:0]               used_q;

  // record being written
  logic                                busy_q;
  logic [     WordW-1:0]               word_q;
  logic [  ReadoutW-1:0]               rec_q          [ReadoutRecordWords];

  // fifo pointers, one extra bit to tell full from empty
  logic [        PtrW:0]               wptr_q;
  logic [        PtrW:0]               rptr_q;

  // two-entry output queue behind the one-cycle ram read
  logic                                read_pending_q;
  logic                                read_last_q;
  logic [QueueDepth-1:0]               queue_last_q;
  logic                                queue_head_q;
  logic [    QueueW-1:0]               queue_count_q;

  // packed, so that synthesis keeps the output register apart from the queue
  logic [QueueDepth-1:0][ReadoutW-1:0] queue_data_q;

  // records fully written and not yet started on the stream
  logic [     UsedW-1:0]               complete_q;

  // stream outputs
  logic                                out_valid_q;
  logic [  ReadoutW-1:0]               out_data_q;
  logic                                out_last_q;
  logic                                out_fifo_q;
  logic                                out_end_q;

  logic                                accept;
  logic                                drop;
  logic                                pop;
  logic                                ram_we;
  logic                                ram_re;
  logic [  ReadoutW-1:0]               ram_rdata;
  logic                                queue_tail;
  logic                                head_d;
  logic [    QueueW-1:0]               count_d;
  logic                                fifo_valid;
  logic [  ReadoutW-1:0]               fifo_data;
  logic                                fifo_last;
  logic                                accepted;
  logic                                out_ready;

  assign accept = rec_valid_i & !busy_q & (used_q <= AcceptLimit);
  assign drop = rec_valid_i & !accept;
  assign accepted = ro_tvalid_o & ro_tready_i;

  // reservation and record writes
  assign ram_we = busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      busy_q <= 1'b0;
      word_q <= '0;
      wptr_q <= '0;
    end else begin
      used_q <= used_q + (accept ? RecordWords : '0) - UsedW'(accepted && out_fifo_q);
      if (accept) begin
        busy_q <= 1'b1;
        word_q <= '0;
      end else if (busy_q) begin
        word_q <= word_q + 1'b1;
        if (word_q == LastWord) begin
          busy_q <= 1'b0;
        end
      end
      if (ram_we) begin
        wptr_q <= wptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      rec_q <= rec_i;
    end
  end

  gct_ram_1r1w #(
      .Width(ReadoutW),
      .Depth(Depth)
  ) u_fifo_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(wptr_q[PtrW-1:0]),
      .wdata_i(rec_q[word_q]),
      .re_i   (ram_re),
      .raddr_i(rptr_q[PtrW-1:0]),
      .rdata_o(ram_rdata)
  );

  // read ahead while the queue has room for the word in flight
  assign ram_re = (wptr_q != rptr_q)
                & ((QueueW + 1)'(queue_count_q) + (QueueW + 1)'(read_pending_q)
                   <= (QueueW + 1)'(pop) + (QueueW + 1)'(1));
  assign queue_tail = queue_head_q ^ (queue_count_q != '0);
  assign head_d = queue_head_q ^ pop;
  assign count_d = queue_count_q + QueueW'(read_pending_q) - QueueW'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rptr_q         <= '0;
      read_pending_q <= 1'b0;
      read_last_q    <= 1'b0;
      queue_head_q   <= 1'b0;
      queue_count_q  <= '0;
      queue_last_q   <= '0;
    end else begin
      read_pending_q <= ram_re;
      if (ram_re) begin
        rptr_q      <= rptr_q + 1'b1;
        read_last_q <= rptr_q[WordW-1:0] == LastWord;
      end
      if (read_pending_q) begin
        queue_last_q[queue_tail] <= read_last_q;
      end
      queue_head_q  <= head_d;
      queue_count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      queue_data_q[queue_tail] <= ram_rdata;
    end
  end

  assign fifo_valid = queue_count_q != '0;
  assign fifo_data  = queue_data_q[queue_head_q];
  assign fifo_last  = queue_last_q[queue_head_q];

  // source of the packet, chosen between packets with a complete record first
  typedef enum logic [1:0] {
    SRC_NONE,
    SRC_FIFO,
    SRC_SPY
  } source_e;

  source_e                owner_q;
  source_e                source;
  logic                   src_valid;
  logic    [ReadoutW-1:0] src_data;
  logic                   src_last;
  logic                   move;

  always_comb begin
    source = owner_q;
    if (owner_q == SRC_NONE) begin
      if (complete_q != '0) begin
        source = SRC_FIFO;
      end else if (spy_valid_i) begin
        source = SRC_SPY;
      end
    end
    src_valid = 1'b0;
    src_data  = fifo_data;
    src_last  = fifo_last;
    if (source == SRC_FIFO) begin
      src_valid = fifo_valid;
    end else if (source == SRC_SPY) begin
      src_valid = spy_valid_i;
      src_data  = spy_data_i;
      src_last  = spy_last_i;
    end
  end

  assign out_ready = !out_valid_q || ro_tready_i;
  assign move = src_valid && out_ready;
  assign pop = move && source == SRC_FIFO;
  assign spy_pop_o = move && source == SRC_SPY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q     <= SRC_NONE;
      complete_q  <= '0;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_fifo_q  <= 1'b0;
      out_end_q   <= 1'b0;
    end else begin
      // the source is chosen again every cycle until the first word of its packet moves
      if (move) begin
        owner_q <= src_last ? SRC_NONE : source;
      end
      complete_q <= complete_q + UsedW'(busy_q && word_q == LastWord) - UsedW'(pop && fifo_last);
      if (out_ready) begin
        out_valid_q <= src_valid;
        out_last_q  <= src_last;
        out_fifo_q  <= source == SRC_FIFO;
        out_end_q   <= source == SRC_SPY && spy_end_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      out_data_q <= src_data;
    end
  end

  assign ro_tvalid_o = out_valid_q;
  assign ro_tdata_o  = out_data_q;
  assign ro_tlast_o  = out_last_q;
  assign written_o   = accept;
  assign dropped_o   = drop;
  assign spy_done_o  = accepted && out_end_q;

  `GCT_ASSERT(used_bounded, used_q <= UsedW'(Depth))
  `GCT_ASSERT(ram_never_overflows, (wptr_q - rptr_q) <= (PtrW + 1)'(Depth))
  `GCT_ASSERT(queue_bounded, queue_count_q <= QueueW'(QueueDepth))
  `GCT_ASSERT(complete_bounded, complete_q <= UsedW'(Depth / ReadoutRecordWords))
  `GCT_ASSERT(fifo_source_complete, owner_q == SRC_NONE && source == SRC_FIFO |-> complete_q != '0)
  `GCT_ASSERT(spy_pop_has_word, spy_pop_o |-> spy_valid_i)
  `GCT_ASSERT(fifo_pop_has_word, pop |-> fifo_valid)
  `GCT_ASSERT(no_record_while_writing, rec_valid_i |-> !busy_q)
  `GCT_ASSERT(stream_hold, ro_tvalid_o && !ro_tready_i |=> ro_tvalid_o && $stable(ro_tdata_o)
                           && $stable(ro_tlast_o))
  `GCT_ASSERT(accept_has_word, accepted && out_fifo_q |-> used_q != '0)

endmodule
