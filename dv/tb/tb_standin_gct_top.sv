`include "gct_assert.svh"

// testbench stand-in with the ports of gct_top, built on the reference model, for bench bring-up only
module gct_top
  import gct_pkg::*;
  import gct_const_pkg::*;
  import gct_model_pkg::*;
  import tb_pkg::*;
#(
    parameter build_e Build = BUILD_PROMPT
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  stub_word_t [  NumLinks-1:0]       link_stub_i,
    input  logic       [  NumLinks-1:0]       link_stub_valid_i,
    input  logic       [  NumLinks-1:0][31:0] link_frame_i,
    input  logic       [  NumLinks-1:0]       link_frame_valid_i,
    input  logic       [  NumLinks-1:0]       link_frame_kind_i,
    output logic                              trk_tvalid_o,
    input  logic                              trk_tready_i,
    output logic       [    TrackW-1:0]       trk_tdata_o,
    output logic                              trk_tlast_o,
    output logic                              ro_tvalid_o,
    input  logic                              ro_tready_i,
    output logic       [  ReadoutW-1:0]       ro_tdata_o,
    output logic                              ro_tlast_o,
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    input  logic       [  ApbAddrW-1:0]       paddr_i,
    input  logic       [  ApbDataW-1:0]       pwdata_i,
    input  logic       [ApbDataW/8-1:0]       pstrb_i,
    input  logic       [           2:0]       pprot_i,
    output logic       [  ApbDataW-1:0]       prdata_o,
    output logic                              pready_o,
    output logic                              pslverr_o,
    output logic                              irq_o
);

  localparam int unsigned RecordWrite = WinRelease;

  typedef struct {
    logic [ReadoutW-1:0] data;
    logic last;
  } fifo_word_t;

  tb_block_state state;
  logic [1:0] live_q;
  logic live;
  longint unsigned now;

  tb_expect out_queue[$];
  tb_expect record_queue[$];
  longint unsigned last_accept;
  bit any_accept;
  fifo_word_t fifo[$];
  int unsigned waits_left;

  logic trk_valid_q;
  logic [TrackW-1:0] trk_data_q;
  logic trk_last_q;
  logic ro_valid_q;
  logic [ReadoutW-1:0] ro_data_q;
  logic ro_last_q;
  logic pready_q;
  logic [ApbDataW-1:0] prdata_q;
  logic pslverr_q;
  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= '0;
    else live_q <= {live_q[0], 1'b1};
  end
  assign live = live_q[1];

  assign trk_tvalid_o = trk_valid_q && live;
  assign trk_tdata_o = trk_data_q;
  assign trk_tlast_o = trk_last_q;
  assign ro_tvalid_o = ro_valid_q && live;
  assign ro_tdata_o = ro_data_q;
  assign ro_tlast_o = ro_last_q;
  assign pready_o = pready_q && live;
  assign prdata_o = prdata_q;
  assign pslverr_o = pslverr_q;
  assign irq_o = irq_q && live;

  // +STANDIN_FAULT=n plants one known error, to show that the bench catches it
  int unsigned fault;

  initial begin
    if (!$value$plusargs("STANDIN_FAULT=%d", fault)) fault = 0;
    state = new();
    if (fault == 6) state.swap_delay = 1;
  end

  function automatic void reset_all();
    state.reset();
    out_queue.delete();
    record_queue.delete();
    any_accept = 1'b0;
    fifo.delete();
    waits_left = 0;
  endfunction

  function automatic bit is_counter(logic [ApbAddrW-1:0] address);
    if (address[1:0] != 2'b00) return 1'b0;
    if (address >= CntLinkBase && address < CntLinkBase + 16 * NumLinks)
      return address[3:0] < 4 * LinkCauses;
    if (address >= CntPortBase && address < CntBudgetBase + 4 * NumMems) return 1'b1;
    if (address >= CntPairBase && address < CntFitBase + RegionCounterStride * NumRegions)
      return 1'b1;
    return address >= CntGuestBase && address <= CntReadoutWritten;
  endfunction

  function automatic void register_read(logic [ApbAddrW-1:0] address, logic write,
                                        output logic [ApbDataW-1:0] rdata, output logic error);
    const_bank_t copy;
    rdata = '0;
    error = 1'b0;
    if (address >= BankBase) begin
      copy = state.banks[address[BankOffsetW]];
      error = !const_access(copy, address[BankOffsetW-1:0], 1'b0, '0, rdata) ||
          (write && state.bank_in_use(address[BankOffsetW]));
      return;
    end
    if (is_counter(address)) begin
      rdata = state.counter(address);
      error = write;
      return;
    end
    case (address)
      RegId: rdata = IdValue;
      RegBuild: rdata = BuildValue;
      RegCtrl: rdata = 32'(state.run);
      RegSwap: rdata = 32'(state.pending);
      RegStatus: rdata = state.status();
      RegLinkEn: rdata = 32'(state.enable);
      RegAlignCfg: rdata = {20'h0, 4'(state.loss), 3'h0, 5'(state.threshold)};
      RegIrqStatus: rdata = 32'(state.irq_status);
      RegIrqEnable: rdata = 32'(state.irq_enable);
      RegEventCount: rdata = state.event_count;
      RegCounterClear: rdata = '0;
      default: error = 1'b1;
    endcase
    if (write && address inside {RegId, RegBuild, RegStatus, RegEventCount}) error = 1'b1;
  endfunction

  function automatic void write_records();
    while (record_queue.size() > 0 && now >= record_queue[0].start + RecordWrite) begin
      tb_expect item;
      logic [ReadoutW-1:0] words[ReadoutRecordWords];
      item = record_queue.pop_front();
      if (fifo.size() + ReadoutRecordWords + (fault == 7 ? 8 : 0) > ReadoutFifoWords) begin
        state.add(CntReadoutDrop, 1);
        state.irq_status[IrqReadoutDrop] = 1'b1;
        continue;
      end
      state.add(CntReadoutWritten, 1);
      expected_record(item, words);
      foreach (words[index]) begin
        fifo_word_t word;
        word.data = words[index];
        word.last = index == ReadoutRecordWords - 1;
        fifo.push_back(word);
      end
    end
  endfunction

  always @(posedge clk_i) begin
    link_cycle_t line[NumLinks];
    tb_expect item;
    tb_expect head;
    tb_expect freed;
    logic [ApbDataW-1:0] rdata;
    logic error;
    logic next_ready;
    logic write_done;

    now++;
    state.now = now;
    if (!rst_ni) reset_all();

    // apb, also while in reset so that an access can wait for its end
    write_done = psel_i && penable_i && pready_o && pwrite_i && !pslverr_o;
    if (psel_i && !penable_i) waits_left = is_counter(paddr_i) && fault != 5 ? 1 : 0;
    else if (psel_i && penable_i && !pready_o && live && waits_left > 0) waits_left--;
    next_ready = psel_i && !(penable_i && pready_o) && waits_left == 0;

    if (live) begin
      sample_links(link_stub_i, link_stub_valid_i, link_frame_i, link_frame_valid_i,
                   link_frame_kind_i, line);
      item = state.step(line);
      if (item != null) begin
        if (fault == 4) state.add(CntUnrouted, 1);
        out_queue.push_back(item);
        record_queue.push_back(item);
      end

      // output pages, decided before this cycle's acceptance
      freed = null;
      if (fault == 3 && trk_valid_q && trk_tready_i &&
          out_queue[0].next_word == out_queue[0].out.words.size() - 1)
        freed = out_queue[0];
      state.decide_pages(out_queue, freed);

      if (trk_valid_q && trk_tready_i) begin
        head = out_queue[0];
        head.next_word++;
        if (head.next_word == head.out.words.size()) begin
          head.done   = 1'b1;
          last_accept = now;
          any_accept  = 1'b1;
          void'(out_queue.pop_front());
        end
      end
      head = out_queue.size() > 0 ? out_queue[0] : null;
      if (head != null && head.decided &&
          (head.next_word > 0 || (now + 1 >= head.start + LatencyCycles + (fault == 1) &&
                                  (!any_accept || now >= last_accept)))) begin
        trk_valid_q <= 1'b1;
        trk_data_q  <= head.out.words[head.next_word] ^ TrackW'(fault == 2 && head.next_word == 1);
        trk_last_q  <= head.next_word == head.out.words.size() - 1;
      end else begin
        trk_valid_q <= 1'b0;
        trk_data_q  <= '0;
        trk_last_q  <= 1'b0;
      end

      if (ro_valid_q && ro_tready_i) void'(fifo.pop_front());
      write_records();
      ro_valid_q <= fifo.size() > 0;
      ro_data_q  <= fifo.size() > 0 ? fifo[0].data : '0;
      ro_last_q  <= fifo.size() > 0 ? fifo[0].last : 1'b0;
    end else begin
      trk_valid_q <= 1'b0;
      ro_valid_q  <= 1'b0;
    end

    // a write counts from the cycle after it completes
    if (write_done) state.write(paddr_i, pwdata_i);
    register_read(paddr_i, pwrite_i, rdata, error);
    pready_q <= next_ready;
    prdata_q <= rdata;
    pslverr_q <= error;
    irq_q <= |(state.irq_status & state.irq_enable);
  end

  `GCT_ASSERT(NoOutputInReset, !live |-> !trk_tvalid_o && !ro_tvalid_o)

endmodule
