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

  localparam int unsigned SwapDelay = 3;
  localparam int unsigned RecordWrite = WinRelease;
  localparam int unsigned CountMax = (1 << CntW) - 1;

  class standin_event;
    slot_out out;
    longint unsigned start;
    bit decided;
    bit dropped;
    bit done;
    bit recorded;
    int unsigned next_word;
  endclass

  typedef struct {
    longint unsigned start;
    logic bank;
  } flight_t;

  typedef struct {
    logic [ReadoutW-1:0] data;
    logic last;
  } fifo_word_t;

  gct_model model;
  logic [1:0] live_q;
  logic live;
  longint unsigned now;

  logic run;
  logic [NumLinks-1:0] enable;
  int unsigned threshold;
  int unsigned loss;
  logic [IrqBits-1:0] irq_status;
  logic [IrqBits-1:0] irq_enable;
  logic [31:0] event_count;
  const_bank_t banks[2];
  logic active;
  logic pending;
  longint unsigned swap_cycle;
  int unsigned check_code;
  int unsigned counts[int unsigned];

  bit aligned;
  int unsigned slot_pos;
  bit capturing;
  slot_in capture;
  longint unsigned slot_start;
  int unsigned empty_run;
  flight_t flights[$];
  standin_event out_queue[$];
  standin_event record_queue[$];
  standin_event page_owner[OutPages];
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
  assign irq_o = |(irq_status & irq_enable) && live;

  // +STANDIN_FAULT=n plants one known error, to show that the bench catches it
  int unsigned fault;

  initial begin
    model = new();
    if (!$value$plusargs("STANDIN_FAULT=%d", fault)) fault = 0;
  end

  function automatic void add(int unsigned address, int unsigned value);
    if (value == 0) return;
    if (!counts.exists(address)) counts[address] = 0;
    counts[address] += value;
  endfunction

  function automatic void reset_all();
    model.reset();
    banks[0] = DefaultConsts;
    banks[1] = DefaultConsts;
    run = 1'b0;
    enable = LinkEnReset[NumLinks-1:0];
    threshold = AlignCfgReset[4:0];
    loss = AlignCfgReset[11:8];
    irq_status = '0;
    irq_enable = '0;
    event_count = '0;
    active = 1'b0;
    pending = 1'b0;
    check_code = 0;
    counts.delete();
    aligned   = 1'b0;
    capturing = 1'b0;
    empty_run = 0;
    flights.delete();
    out_queue.delete();
    record_queue.delete();
    foreach (page_owner[page]) page_owner[page] = null;
    any_accept = 1'b0;
    fifo.delete();
    waits_left = 0;
  endfunction

  function automatic bit in_use(logic bank);
    if (bank == active || pending) return 1'b1;
    foreach (flights[index]) if (flights[index].bank == bank) return 1'b1;
    return 1'b0;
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
      copy = banks[address[BankOffsetW]];
      error = !const_access(copy, address[BankOffsetW-1:0], 1'b0, '0, rdata) ||
          (write && in_use(address[BankOffsetW]));
      return;
    end
    if (is_counter(address)) begin
      if (counts.exists(address)) rdata = counts[address] > CountMax ? CountMax : counts[address];
      error = write;
      return;
    end
    case (address)
      RegId: rdata = IdValue;
      RegBuild: rdata = BuildValue;
      RegCtrl: rdata = 32'(run);
      RegSwap: rdata = 32'(pending);
      RegStatus: rdata = {24'h0, 4'(check_code), !in_use(!active), pending, active, aligned};
      RegLinkEn: rdata = 32'(enable);
      RegAlignCfg: rdata = {20'h0, 4'(loss), 3'h0, 5'(threshold)};
      RegIrqStatus: rdata = 32'(irq_status);
      RegIrqEnable: rdata = 32'(irq_enable);
      RegEventCount: rdata = event_count;
      RegCounterClear: rdata = '0;
      default: error = 1'b1;
    endcase
    if (write && address inside {RegId, RegBuild, RegStatus, RegEventCount}) error = 1'b1;
  endfunction

  function automatic void take_swap();
    active = !active;
    model.swap();
    pending = 1'b0;
    check_code = 0;
    irq_status[IrqSwapDone] = 1'b1;
  endfunction

  function automatic void register_write(logic [ApbAddrW-1:0] address, logic [ApbDataW-1:0] wdata);
    logic [31:0] unused;
    logic bank;
    if (address >= BankBase) begin
      bank = address[BankOffsetW];
      void'(const_access(banks[bank], address[BankOffsetW-1:0], 1'b1, wdata, unused));
      model.set_const(bank, banks[bank]);
      return;
    end
    case (address)
      RegCtrl: run = wdata[0];
      RegSwap: begin
        if (wdata[0] && !pending) begin
          check_code = const_check(banks[!active]);
          if (check_code != 0) irq_status[IrqSwapRefused] = 1'b1;
          else begin
            pending = 1'b1;
            swap_cycle = now;
          end
        end
      end
      RegLinkEn: enable = wdata[NumLinks-1:0];
      RegAlignCfg: begin
        threshold = wdata[4:0];
        loss = wdata[11:8];
      end
      RegIrqStatus: irq_status &= ~wdata[IrqBits-1:0];
      RegIrqEnable: irq_enable = wdata[IrqBits-1:0];
      RegCounterClear: if (wdata[0]) counts.delete();
      default: ;
    endcase
  endfunction

  function automatic void start_slot(link_cycle_t line[NumLinks]);
    logic [TagW-1:0] tag;
    flight_t flight;
    if (pending && now >= swap_cycle + (fault == 6 ? 1 : SwapDelay)) take_swap();
    capture = new();
    capture.enable = enable;
    capture.threshold = threshold;
    capturing = 1'b1;
    slot_start = now;
    if (vote(line, enable, threshold, tag)) begin
      flight.start = now;
      flight.bank  = active;
      flights.push_back(flight);
    end
  endfunction

  function automatic void finish_slot();
    slot_out out;
    standin_event item;
    capturing = 1'b0;
    out = model.run_slot(capture);
    if (!out.valid) begin
      empty_run++;
      if (empty_run >= loss) irq_status[IrqAlignLost] = 1'b1;
      return;
    end
    empty_run = 0;
    event_count++;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      for (int unsigned cause = 0; cause < LinkCauses; cause++) begin
        add(CntLinkBase + 16 * link + 4 * cause, out.link_fail[link][cause]);
      end
    end
    for (int unsigned mem = 0; mem < NumMems; mem++) begin
      add(CntPortBase + 4 * mem, out.port_trunc[mem]);
      add(CntBudgetBase + 4 * mem, out.budget_trunc[mem]);
    end
    for (int unsigned region = 0; region < NumRegions; region++) begin
      for (int unsigned stype = 0; stype < RegionCounterStride / 4; stype++) begin
        add(CntPairBase + RegionCounterStride * region + 4 * stype, out.pair_trunc[region][stype]);
        add(CntSeedBufBase + RegionCounterStride * region + 4 * stype,
            out.sbuf_trunc[region][stype]);
        add(CntMatchBase + RegionCounterStride * region + 4 * stype,
            out.match_trunc[region][stype]);
        add(CntFitBase + RegionCounterStride * region + 4 * stype, out.fit_trunc[region][stype]);
      end
      add(CntGuestBase + 4 * region, out.guests[region]);
      add(CntMergeBase + 4 * region, out.merges[region]);
      add(CntDupBase + 4 * region, out.dup_removed[region]);
      add(CntCapBase + 4 * region, out.region_cap[region]);
    end
    add(CntOverflow, out.overflow);
    add(CntUnrouted, out.unrouted + (fault == 4));
    item = new();
    item.out = out;
    item.start = slot_start;
    out_queue.push_back(item);
    record_queue.push_back(item);
  endfunction

  function automatic void write_records();
    while (record_queue.size() > 0 && now >= record_queue[0].start + RecordWrite) begin
      standin_event  item;
      readout_head_t head;
      item = record_queue.pop_front();
      if (fifo.size() + ReadoutRecordWords + (fault == 7 ? 8 : 0) > ReadoutFifoWords) begin
        add(CntReadoutDrop, 1);
        irq_status[IrqReadoutDrop] = 1'b1;
        continue;
      end
      add(CntReadoutWritten, 1);
      for (int unsigned index = 0; index < ReadoutRecordWords; index++) begin
        fifo_word_t word;
        word.data = item.out.record[index];
        word.last = index == ReadoutRecordWords - 1;
        if (item.dropped && index == 0) begin
          head = word.data;
          head.count = '0;
          word.data = head;
        end
        if (item.dropped && index == ReadoutRecordWords - 1) word.data[0] = 1'b1;
        fifo.push_back(word);
      end
    end
  endfunction

  always @(posedge clk_i) begin
    link_cycle_t line[NumLinks];
    standin_event head;
    logic [ApbDataW-1:0] rdata;
    logic error;
    logic next_ready;

    now++;
    if (!rst_ni) reset_all();

    // apb, also while in reset so that an access can wait for its end
    if (psel_i && penable_i && pready_o && pwrite_i && !pslverr_o)
      register_write(paddr_i, pwdata_i);
    if (psel_i && !penable_i) waits_left = is_counter(paddr_i) && fault != 5 ? 1 : 0;
    else if (psel_i && penable_i && !pready_o && live && waits_left > 0) waits_left--;
    next_ready = psel_i && !(penable_i && pready_o) && waits_left == 0;
    register_read(paddr_i, pwrite_i, rdata, error);
    pready_q  <= next_ready;
    prdata_q  <= rdata;
    pslverr_q <= error;

    if (live) begin
      for (int unsigned link = 0; link < NumLinks; link++) begin
        line[link].stub_valid = link_stub_valid_i[link];
        line[link].stub = link_stub_i[link];
        line[link].frame_valid = link_frame_valid_i[link];
        line[link].frame_kind = link_frame_kind_i[link];
        line[link].frame = link_frame_i[link];
      end
      while (flights.size() > 0 && now >= flights[0].start + WinRelease) void'(flights.pop_front());
      if (pending && !aligned && now >= swap_cycle + SwapDelay) take_swap();

      if (aligned) begin
        slot_pos = (slot_pos + 1) % SlotCycles;
        if (slot_pos == 0) begin
          if (run) start_slot(line);
          else aligned = 1'b0;
        end
      end else if (run && flights.size() == 0) begin
        logic [TagW-1:0] tag;
        if (vote(line, enable, threshold, tag)) begin
          aligned   = 1'b1;
          slot_pos  = 0;
          empty_run = 0;
          model.align();
          start_slot(line);
        end
      end
      if (capturing) begin
        for (int unsigned link = 0; link < NumLinks; link++) begin
          capture.stub_valid[link][slot_pos] = line[link].stub_valid;
          capture.stub[link][slot_pos] = line[link].stub;
          capture.frame_valid[link][slot_pos] = line[link].frame_valid;
          capture.frame_kind[link][slot_pos] = line[link].frame_kind;
          capture.frame[link][slot_pos] = line[link].frame;
        end
        if (slot_pos == LastCycle) finish_slot();
      end

      // output pages, checked before this cycle's acceptance
      for (int index = 0; index < out_queue.size(); index++) begin
        standin_event item;
        int unsigned  page;
        item = out_queue[index];
        if (item.decided || now < item.start + WinFormat) continue;
        item.decided = 1'b1;
        page = item.out.number % OutPages;
        if (page_owner[page] != null && !page_owner[page].done &&
            !(fault == 3 && trk_valid_q && trk_tready_i && out_queue[0] == page_owner[page] &&
              page_owner[page].next_word == page_owner[page].out.words.size() - 1)) begin
          item.dropped = 1'b1;
          add(CntPageDrop, 1);
          out_queue.delete(index);
          index--;
        end else begin
          page_owner[page] = item;
        end
      end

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
  end

  `GCT_ASSERT(NoOutputInReset, !live |-> !trk_tvalid_o && !ro_tvalid_o)

endmodule
