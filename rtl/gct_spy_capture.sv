`include "gct_assert.svh"

module gct_spy_capture
  import gct_pkg::*;
#(
    localparam int unsigned StoreDepth = 128,
    localparam int unsigned PtrW = $clog2(StoreDepth),
    localparam int unsigned LinkIdxW = $clog2(NumLinks),
    localparam int unsigned MapCountW = $clog2(SlotCycles + 1),
    localparam int unsigned MapW = CycleW + 2 * NumLinks,
    localparam int unsigned FrameW = CrcW + 1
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

    // event start and buffer state
    input logic            start_i,
    input logic [EvtW-1:0] start_event_i,
    input logic            busy_i,

    // raw words of the two most recent events, by event parity
    output logic [        EvtW-1:0] slot_event_o     [2],
    output logic                    slot_clean_o     [2],
    output logic [SpyRawCountW-1:0] slot_words_o     [2],
    output logic [   MapCountW-1:0] slot_maps_o      [2],
    output logic [        PtrW-1:0] slot_map_base_o  [2],
    output logic [        PtrW-1:0] slot_stub_base_o [2][NumLinks],
    output logic [        PtrW-1:0] slot_frame_base_o[2][NumLinks],

    // reads for the sender
    input  logic                map_re_i,
    input  logic [    PtrW-1:0] map_raddr_i,
    output logic [    MapW-1:0] map_rdata_o,
    input  logic                link_re_i,
    input  logic                link_is_frame_i,
    input  logic [LinkIdxW-1:0] link_i,
    input  logic [    PtrW-1:0] link_raddr_i,
    output logic [ReadoutW-1:0] link_rdata_o
);

  localparam int unsigned InputDelay = LinkDelay;
  localparam int unsigned WordCountW = $clog2(2 * NumLinks + 2);

  typedef struct packed {
    stub_word_t        stub;
    logic [FrameW-1:0] frame;
  } link_word_t;

  // input copies and delay line, so that cycle 0 of an event is at the end of the line when its
  // start strobe arrives
  link_word_t [  NumLinks-1:0] word_q       [InputDelay];
  logic       [  NumLinks-1:0] stub_valid_q [InputDelay];
  logic       [  NumLinks-1:0] frame_valid_q[InputDelay];
  logic       [WordCountW-1:0] words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < InputDelay; k++) begin
        stub_valid_q[k]  <= '0;
        frame_valid_q[k] <= '0;
      end
      words_q <= '0;
    end else begin
      stub_valid_q[0]  <= link_stub_valid_i & link_enable_i;
      frame_valid_q[0] <= link_frame_valid_i & link_enable_i;
      for (int k = 1; k < InputDelay; k++) begin
        stub_valid_q[k]  <= stub_valid_q[k-1];
        frame_valid_q[k] <= frame_valid_q[k-1];
      end
      words_q <= WordCountW'(stub_valid_q[InputDelay-2] != '0 || frame_valid_q[InputDelay-2] != '0)
               + WordCountW'($countones(
          stub_valid_q[InputDelay-2]
      )) + WordCountW'($countones(
          frame_valid_q[InputDelay-2]
      ));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLinks; l++) begin
      word_q[0][l] <= '{stub: link_stub_i[l], frame: {link_frame_kind_i[l], link_frame_i[l]}};
    end
    for (int k = 1; k < InputDelay; k++) begin
      word_q[k] <= word_q[k-1];
    end
  end

  // capture window of the event at the end of the line
  logic [  CycleW-1:0] cycle_q;
  logic                run_q;
  logic                slot_q;
  logic [         3:0] busy_hist_q;
  logic                clean_q     [2];
  logic                capture;
  logic                slot;
  logic [  CycleW-1:0] cycle;
  logic [NumLinks-1:0] stub_valid;
  logic [NumLinks-1:0] frame_valid;
  logic                any_valid;

  assign slot = start_i ? start_event_i[0] : slot_q;
  assign cycle = start_i ? '0 : cycle_q;
  assign stub_valid = stub_valid_q[InputDelay-1];
  assign frame_valid = frame_valid_q[InputDelay-1];
  assign any_valid = stub_valid != '0 || frame_valid != '0;

  // the buffer state of cycles 0 to 4 is known only in cycle 4
  assign capture = start_i ? !(busy_i || busy_hist_q != '0) : run_q && clean_q[slot_q] && !busy_i;

  // store pointers, running on from event to event
  logic [PtrW-1:0] map_ptr_q;
  logic [PtrW-1:0] stub_ptr_q [NumLinks];
  logic [PtrW-1:0] frame_ptr_q[NumLinks];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q     <= '0;
      run_q       <= 1'b0;
      slot_q      <= 1'b0;
      busy_hist_q <= '0;
      map_ptr_q   <= '0;
      for (int s = 0; s < 2; s++) begin
        clean_q[s]         <= 1'b0;
        slot_event_o[s]    <= '0;
        slot_words_o[s]    <= '0;
        slot_maps_o[s]     <= '0;
        slot_map_base_o[s] <= '0;
        for (int l = 0; l < NumLinks; l++) begin
          slot_stub_base_o[s][l]  <= '0;
          slot_frame_base_o[s][l] <= '0;
        end
      end
      for (int l = 0; l < NumLinks; l++) begin
        stub_ptr_q[l]  <= '0;
        frame_ptr_q[l] <= '0;
      end
    end else begin
      busy_hist_q <= {busy_hist_q[2:0], busy_i};

      if (start_i) begin
        run_q  <= 1'b1;
        slot_q <= start_event_i[0];
      end else if (run_q && 32'(cycle_q) == SlotCycles - 1) begin
        run_q <= 1'b0;
      end
      cycle_q <= cycle + 1'b1;

      // any busy cycle from cycle 0 on bars the raw words of both events in capture
      for (int s = 0; s < 2; s++) begin
        if (busy_i) begin
          clean_q[s] <= 1'b0;
        end
      end

      if (start_i) begin
        clean_q[slot]         <= capture;
        slot_event_o[slot]    <= start_event_i;
        slot_map_base_o[slot] <= map_ptr_q;
        slot_words_o[slot]    <= SpyRawCountW'(words_q);
        slot_maps_o[slot]     <= MapCountW'(any_valid);
        for (int l = 0; l < NumLinks; l++) begin
          slot_stub_base_o[slot][l]  <= stub_ptr_q[l];
          slot_frame_base_o[slot][l] <= frame_ptr_q[l];
        end
      end else if (run_q) begin
        // saturate, any count past the limit is a size drop
        if (slot_words_o[slot] <= SpyRawCountW'((1 << SpyRawCountW) - 1 - 2 * NumLinks - 1)) begin
          slot_words_o[slot] <= slot_words_o[slot] + SpyRawCountW'(words_q);
        end
        slot_maps_o[slot] <= slot_maps_o[slot] + MapCountW'(any_valid);
      end

      if (capture && any_valid) begin
        map_ptr_q <= map_ptr_q + 1'b1;
      end
      for (int l = 0; l < NumLinks; l++) begin
        if (capture && stub_valid[l]) begin
          stub_ptr_q[l] <= stub_ptr_q[l] + 1'b1;
        end
        if (capture && frame_valid[l]) begin
          frame_ptr_q[l] <= frame_ptr_q[l] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign slot_clean_o[s] = clean_q[s];
  end

  // stores
  logic [LinkIdxW-1:0] read_link_q;
  logic                read_frame_q;
  logic [ReadoutW-1:0] stub_rdata   [NumLinks];
  logic [  FrameW-1:0] frame_rdata  [NumLinks];

  gct_ram_1r1w #(
      .Width     (MapW),
      .Depth     (StoreDepth),
      .MacroDepth(StoreDepth),
      .MacroWidth(ReadoutW)
  ) u_map (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (capture && any_valid),
      .waddr_i(map_ptr_q),
      .wdata_i({cycle, frame_valid, stub_valid}),
      .re_i   (map_re_i),
      .raddr_i(map_raddr_i),
      .rdata_o(map_rdata_o)
  );

  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    gct_ram_1r1w #(
        .Width     (ReadoutW),
        .Depth     (StoreDepth),
        .MacroDepth(StoreDepth),
        .MacroWidth(ReadoutW)
    ) u_stub (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (capture && stub_valid[l]),
        .waddr_i(stub_ptr_q[l]),
        .wdata_i(word_q[InputDelay-1][l].stub),
        .re_i   (link_re_i && !link_is_frame_i && 32'(link_i) == l),
        .raddr_i(link_raddr_i),
        .rdata_o(stub_rdata[l])
    );

    gct_ram_1r1w #(
        .Width     (FrameW),
        .Depth     (StoreDepth),
        .MacroDepth(StoreDepth),
        .MacroWidth(ReadoutW)
    ) u_frame (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (capture && frame_valid[l]),
        .waddr_i(frame_ptr_q[l]),
        .wdata_i(word_q[InputDelay-1][l].frame),
        .re_i   (link_re_i && link_is_frame_i && 32'(link_i) == l),
        .raddr_i(link_raddr_i),
        .rdata_o(frame_rdata[l])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_link_q  <= '0;
      read_frame_q <= 1'b0;
    end else if (link_re_i) begin
      read_link_q  <= link_i;
      read_frame_q <= link_is_frame_i;
    end
  end

  assign link_rdata_o = read_frame_q ? ReadoutW'(frame_rdata[read_link_q])
                                     : stub_rdata[read_link_q];

  `GCT_ASSERT(read_link_in_range, link_re_i |-> 32'(link_i) < NumLinks)
  `GCT_ASSERT(maps_per_event, run_q |-> 32'(slot_maps_o[slot_q]) <= SlotCycles)

endmodule
