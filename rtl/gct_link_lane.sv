`include "gct_assert.svh"

module gct_link_lane
  import gct_pkg::*;
  import gct_crc_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // link words, already delayed to the slot
    input stub_word_t              stub_i,
    input logic                    stub_valid_i,
    input logic       [FrameW-1:0] frame_i,
    input logic                    frame_valid_i,
    input logic                    frame_kind_i,
    input logic                    enable_i,

    // slot position
    input logic              slot_active_i,
    input logic              slot_first_i,
    input logic              slot_last_i,
    input logic [CycleW-1:0] slot_cycle_i,
    input logic              slot_page_i,
    input logic [  TagW-1:0] slot_tag_i,

    // verdict of the last finished slot
    output link_err_t err_o,

    // replay, the buffer read one cycle ahead of the position
    input  logic                    buf_re_i,
    input  logic                    buf_page_i,
    input  logic       [CycleW-1:0] buf_cycle_i,
    input  logic                    rd_en_i,
    input  logic                    rd_page_i,
    input  logic       [CycleW-1:0] rd_cycle_i,
    output logic                    replay_valid_o,
    output stub_word_t              replay_stub_o
);

  localparam int unsigned BufDepth = LinkPages * SlotCycles;
  localparam int unsigned BufAddrW = $clog2(BufDepth);

  // frame checks
  logic is_header;
  logic is_trailer;
  logic enabled;
  logic seen_trailer;
  logic header_err;
  logic frame_err;
  logic fold_stub;
  logic check_crc;

  logic enabled_q;
  logic seen_trailer_q;
  logic header_err_q;
  logic frame_err_q;

  assign is_header = frame_valid_i && frame_kind_i == FRAME_HEADER;
  assign is_trailer = frame_valid_i && frame_kind_i == FRAME_TRAILER;

  assign enabled = slot_first_i ? enable_i : enabled_q;
  assign seen_trailer = !slot_first_i && seen_trailer_q;

  assign header_err = slot_first_i ? !(is_header && frame_i[TagW-1:0] == slot_tag_i) : header_err_q;

  assign frame_err = (!slot_first_i && frame_err_q)
                   || (is_header && !slot_first_i)
                   || (is_trailer && seen_trailer)
                   || (stub_valid_i && seen_trailer)
                   || (slot_last_i && !seen_trailer && !is_trailer);

  assign fold_stub = stub_valid_i && !seen_trailer;
  assign check_crc = is_trailer && !seen_trailer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q      <= 1'b0;
      seen_trailer_q <= 1'b0;
      header_err_q   <= 1'b0;
      frame_err_q    <= 1'b0;
    end else if (slot_active_i) begin
      enabled_q      <= enabled;
      seen_trailer_q <= seen_trailer || is_trailer;
      header_err_q   <= header_err;
      frame_err_q    <= frame_err;
    end
  end

  // crc stage 1: data terms, with the header folded into the seed in cycle 0
  logic              crc1_valid_q;
  logic              crc1_first_q;
  logic              crc1_last_q;
  logic              crc1_fold_q;
  logic              crc1_check_q;
  logic [  CrcW-1:0] crc1_seed_q;
  logic [  CrcW-1:0] crc1_term_q;
  logic [FrameW-1:0] crc1_trailer_q;
  logic              crc1_header_err_q;
  logic              crc1_frame_err_q;
  logic              crc1_enabled_q;
  logic              crc1_page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc1_valid_q      <= 1'b0;
      crc1_first_q      <= 1'b0;
      crc1_last_q       <= 1'b0;
      crc1_fold_q       <= 1'b0;
      crc1_check_q      <= 1'b0;
      crc1_header_err_q <= 1'b0;
      crc1_frame_err_q  <= 1'b0;
      crc1_enabled_q    <= 1'b0;
      crc1_page_q       <= 1'b0;
    end else begin
      crc1_valid_q      <= slot_active_i;
      crc1_first_q      <= slot_active_i && slot_first_i;
      crc1_last_q       <= slot_active_i && slot_last_i;
      crc1_fold_q       <= slot_active_i && fold_stub;
      crc1_check_q      <= slot_active_i && check_crc;
      crc1_header_err_q <= header_err;
      crc1_frame_err_q  <= frame_err;
      crc1_enabled_q    <= enabled;
      crc1_page_q       <= slot_page_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_active_i) begin
      crc1_seed_q    <= (slot_first_i && is_header) ? crc_next32(CrcInit, frame_i) : CrcInit;
      crc1_term_q    <= crc_next64('0, stub_i);
      crc1_trailer_q <= frame_i;
    end
  end

  // crc stage 2: running state, one xor tree around the loop
  logic [  CrcW-1:0] crc_base;
  logic [  CrcW-1:0] crc_q;
  logic              crc2_valid_q;
  logic              crc2_first_q;
  logic              crc2_last_q;
  logic              crc2_check_q;
  logic [FrameW-1:0] crc2_trailer_q;
  logic              crc2_header_err_q;
  logic              crc2_frame_err_q;
  logic              crc2_enabled_q;
  logic              crc2_page_q;

  assign crc_base = crc1_first_q ? crc1_seed_q : crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q             <= CrcInit;
      crc2_valid_q      <= 1'b0;
      crc2_first_q      <= 1'b0;
      crc2_last_q       <= 1'b0;
      crc2_check_q      <= 1'b0;
      crc2_header_err_q <= 1'b0;
      crc2_frame_err_q  <= 1'b0;
      crc2_enabled_q    <= 1'b0;
      crc2_page_q       <= 1'b0;
    end else begin
      crc2_valid_q      <= crc1_valid_q;
      crc2_first_q      <= crc1_first_q;
      crc2_last_q       <= crc1_last_q;
      crc2_check_q      <= crc1_check_q;
      crc2_header_err_q <= crc1_header_err_q;
      crc2_frame_err_q  <= crc1_frame_err_q;
      crc2_enabled_q    <= crc1_enabled_q;
      crc2_page_q       <= crc1_page_q;
      if (crc1_valid_q) begin
        crc_q <= crc1_fold_q ? crc_next64(crc_base, '0) ^ crc1_term_q : crc_base;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (crc1_valid_q) begin
      crc2_trailer_q <= crc1_trailer_q;
    end
  end

  // crc stage 3: compare with the trailer and close the slot
  logic                      crc_err;
  logic                      crc_err_q;
  link_err_t                 err_q;
  logic      [LinkPages-1:0] pass_q;

  assign crc_err = (!crc2_first_q && crc_err_q) || (crc2_check_q && crc_q != crc2_trailer_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_err_q <= 1'b0;
      err_q     <= '0;
      pass_q    <= '0;
    end else if (crc2_valid_q) begin
      crc_err_q <= crc_err;
      if (crc2_last_q) begin
        err_q <= crc2_enabled_q ?
        '{hdr: crc2_header_err_q, crc: crc_err, frame: crc2_frame_err_q}
        : '0;
        pass_q[crc2_page_q] <= crc2_enabled_q && !(crc2_header_err_q || crc_err || crc2_frame_err_q);
      end
    end
  end

  assign err_o = err_q;

  // stub buffer, valid bits in flops
  // A valid bit is rewritten in every cycle of a slot instead of clearing the page at the slot
  // start, because the replay of event n can still be reading the page when event n + 2 starts.
  logic       [LinkPages-1:0][SlotCycles-1:0] stub_seen_q;
  logic                                       buf_we;
  logic       [ BufAddrW-1:0]                 buf_waddr;
  logic       [ BufAddrW-1:0]                 buf_raddr;
  stub_word_t                                 buf_rdata;

  assign buf_we = slot_active_i && enabled && stub_valid_i;
  assign buf_waddr = slot_page_i ? BufAddrW'(slot_cycle_i) + BufAddrW'(SlotCycles) :
                                   BufAddrW'(slot_cycle_i);
  assign buf_raddr = buf_page_i ? BufAddrW'(buf_cycle_i) + BufAddrW'(SlotCycles) :
                                  BufAddrW'(buf_cycle_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stub_seen_q <= '0;
    end else if (slot_active_i) begin
      stub_seen_q[slot_page_i][slot_cycle_i] <= enabled && stub_valid_i;
    end
  end

  gct_ram_1r1w #(
      .Width($bits(stub_word_t)),
      .Depth(BufDepth)
  ) u_buf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (buf_we),
      .waddr_i(buf_waddr),
      .wdata_i(stub_i),
      .re_i   (buf_re_i),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  // replay outputs, the stub registered after the row select of the buffer
  logic       replay_valid_q;
  stub_word_t replay_stub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= 1'b0;
    end else begin
      replay_valid_q <= rd_en_i && pass_q[rd_page_i] && stub_seen_q[rd_page_i][rd_cycle_i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      replay_stub_q <= buf_rdata;
    end
  end

  assign replay_valid_o = replay_valid_q;
  assign replay_stub_o  = replay_stub_q;

  `GCT_ASSERT(cycle_in_slot, slot_active_i |-> 32'(slot_cycle_i) < SlotCycles)
  `GCT_ASSERT(replay_cycle_in_slot, rd_en_i |-> 32'(rd_cycle_i) < SlotCycles)
  `GCT_ASSERT(buffer_read_ahead, rd_en_i |-> $past(buf_re_i) && $past(buf_cycle_i)
                                 == rd_cycle_i && $past(buf_page_i) == rd_page_i)
  `GCT_ASSERT(first_is_cycle_zero, slot_active_i && slot_first_i |-> slot_cycle_i == '0)
  `GCT_ASSERT(disabled_never_fails, crc2_valid_q && crc2_last_q && !crc2_enabled_q |=> err_q == '0)

endmodule
