`include "gct_assert.svh"

module gct_ctrl
  import gct_pkg::*;
#(
    parameter int unsigned NumTypes = NumSeedTypes,
    parameter build_e      Build    = BUILD_PROMPT
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also gates pready, it is released synchronously
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // apb
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    // link side
    input vote_t                vote_i,
    input logic                 lnk_rpt_valid_i,
    input logic      [EvtW-1:0] lnk_rpt_event_i,
    input link_err_t            lnk_err_i      [NumLinks],

    // monitor
    input  logic     mon_irq_i,
    output reg_req_t mon_req_o,
    input  reg_rsp_t mon_rsp_i,

    // spy capture
    input  logic                       spy_irq_i,
    input  logic                       spy_busy_i,
    input  logic       [     EvtW-1:0] spy_event_i,
    output spy_cause_t                 spy_select_o,
    output logic       [     TagW-1:0] spy_tag_o,
    output logic       [SpyEveryW-1:0] spy_every_o,
    output logic                       spy_restart_o,

    output logic        [NumLinks-1:0] link_enable_o,
    output logic        [   LinkW-1:0] align_threshold_o,
    output win_t                       win_o            [NumSteps],
    output const_wr_t                  const_wr_o
);

  // register map
  localparam logic [ApbAddrW-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrW-1:0] RegBuild = 16'h0004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 16'h0008;
  localparam logic [ApbAddrW-1:0] RegSwap = 16'h000C;
  localparam logic [ApbAddrW-1:0] RegStatus = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegLinkEn = 16'h0014;
  localparam logic [ApbAddrW-1:0] RegAlignCfg = 16'h0018;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 16'h001C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 16'h0020;
  localparam logic [ApbAddrW-1:0] RegEventCount = 16'h0024;

  // address windows
  localparam int unsigned RegWindowW = 8;
  localparam int unsigned CounterWindowW = 12;
  localparam int unsigned TableWindowW = 14;
  localparam logic [1:0] TableWindow = 2'b01;

  localparam logic [ApbDataW-1:0] BlockId = 32'h4743_5446;
  localparam logic [7:0] BuildVersion = 8'h20;

  // field layout
  localparam int unsigned LossW = 4;
  localparam int unsigned LossLsb = 8;
  localparam int unsigned NumIrqs = 5;
  localparam int unsigned IrqAlignLost = 0;
  localparam int unsigned IrqSwapDone = 1;
  localparam int unsigned IrqSwapRefused = 2;
  localparam int unsigned IrqReadoutDrop = 3;
  localparam int unsigned SpyStatusEventLsb = 8;
  localparam logic [LinkW-1:0] ThresholdReset = LinkW'(13);
  localparam logic [LossW-1:0] LossReset = LossW'(4);

  typedef struct packed {
    logic [ApbDataW-9:0] zero;
    logic [3:0]          check;
    logic                shadow_writable;
    logic                pending;
    logic                active;
    logic                aligned;
  } status_t;

  logic                    run_q;
  logic     [NumLinks-1:0] link_en_q;
  logic     [   LinkW-1:0] threshold_q;
  logic     [   LossW-1:0] loss_q;
  logic     [ NumIrqs-1:0] irq_status_q;
  logic     [ NumIrqs-1:0] irq_enable_q;
  logic     [ApbDataW-1:0] event_count_q;
  reg_req_t                mon_req_q;
  logic                    irq_q;
  spy_ctrl_t               spy_ctrl_q;
  logic     [    TagW-1:0] spy_tag_q;
  logic     [SpyEveryW-1:0] spy_every_q;
  logic                    spy_restart_q;

  logic                    access;
  logic                    reg_window;
  logic                    counter_window;
  logic                    table_window;
  logic                    ready;
  logic                    complete;
  logic                    reg_write;
  logic                    reg_err;
  logic                    reg_window_q;
  logic                    counter_window_q;
  logic                    table_window_q;
  logic                    reg_err_q;
  logic     [ApbDataW-1:0] reg_rdata;
  logic                    table_err;
  logic     [ApbDataW-1:0] table_rdata;
  logic                    swap_req;
  logic     [ NumIrqs-1:0] irq_set;
  logic     [ NumIrqs-1:0] irq_clear;
  logic     [ NumIrqs-1:0] irq_status_d;
  logic     [ NumIrqs-1:0] irq_enable_d;
  logic                    mon_issue;
  status_t                 status;

  logic                    aligned;
  logic                    slot_start;
  logic                    event_start;
  logic                    align_lost;
  logic     [         1:0] bank_busy;
  logic                    active_bank;
  logic                    event_bank;
  logic                    swap_pending;
  logic                    shadow_writable;
  logic     [         3:0] check_code;
  logic                    swap_done;
  logic                    swap_refused;

  // apb decode
  assign access = psel_i & penable_i;
  assign reg_window = paddr_i[ApbAddrW-1:RegWindowW] == '0;
  assign counter_window = (paddr_i[ApbAddrW-1:CounterWindowW] == '0) & !reg_window;
  assign table_window = paddr_i[ApbAddrW-1:TableWindowW] == TableWindow;

  // pready is held low in reset, so an access that starts there completes after it
  assign ready = rst_ni & (counter_window ? mon_rsp_i.ready : 1'b1);
  assign complete = access & ready;
  assign reg_write = complete & pwrite_i & reg_window & !reg_err;

  // monitor request, registered, so a counter access takes two wait states
  assign mon_issue = access & counter_window & !mon_req_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_req_q <= '0;
    end else if (mon_issue) begin
      mon_req_q <= '{valid: 1'b1, write: pwrite_i, addr: paddr_i, wdata: pwdata_i};
    end else if (mon_rsp_i.ready) begin
      mon_req_q.valid <= 1'b0;
    end
  end

  assign mon_req_o = mon_req_q;

  assign status = '{
          zero: '0,
          check: check_code,
          shadow_writable: shadow_writable,
          pending: swap_pending,
          active: active_bank,
          aligned: aligned
      };

  always_comb begin
    reg_rdata = '0;
    reg_err   = 1'b0;
    unique case (paddr_i)
      RegId: begin
        reg_rdata = BlockId;
        reg_err   = pwrite_i;
      end
      RegBuild: begin
        reg_rdata = (Build == BUILD_DISPLACED) ? BuildRegDisplaced
                                               : {8'd0, BuildVersion, 8'(NumTypes), 8'd0};
        reg_err   = pwrite_i;
      end
      RegCtrl: reg_rdata = ApbDataW'(run_q);
      RegSwap: reg_rdata = ApbDataW'(swap_pending);
      RegStatus: begin
        reg_rdata = status;
        reg_err   = pwrite_i;
      end
      RegLinkEn: reg_rdata = ApbDataW'(link_en_q);
      RegAlignCfg: reg_rdata = ApbDataW'({loss_q, {(LossLsb - LinkW) {1'b0}}, threshold_q});
      RegIrqStatus: reg_rdata = ApbDataW'(irq_status_q);
      RegIrqEnable: reg_rdata = ApbDataW'(irq_enable_q);
      RegEventCount: begin
        reg_rdata = event_count_q;
        reg_err   = pwrite_i;
      end
      RegSpyCtrl: reg_rdata = spy_ctrl_q;
      RegSpyTag: reg_rdata = ApbDataW'(spy_tag_q);
      RegSpyEvery: reg_rdata = ApbDataW'(spy_every_q);
      RegSpyStatus: begin
        reg_rdata = ApbDataW'({spy_event_i, {(SpyStatusEventLsb - 1) {1'b0}}, spy_busy_i});
        reg_err   = pwrite_i;
      end
      default: reg_err = 1'b1;
    endcase
  end

  // The response takes the address decode of the cycle before, which is that of the
  // same access, because the address is stable from the setup phase. It keeps the
  // decode off the path from paddr_i to pslverr_o. The registers have no reset, so an
  // access that waits in reset is decoded when it completes.
  always_ff @(posedge clk_i) begin
    reg_window_q     <= reg_window;
    counter_window_q <= counter_window;
    table_window_q   <= table_window;
    reg_err_q        <= reg_err;
  end

  // response
  always_comb begin
    prdata_o  = '0;
    pslverr_o = 1'b0;
    if (reg_window_q) begin
      prdata_o  = reg_rdata;
      pslverr_o = reg_err_q;
    end else if (counter_window_q) begin
      prdata_o  = mon_rsp_i.rdata;
      pslverr_o = mon_rsp_i.err;
    end else if (table_window_q) begin
      prdata_o  = table_rdata;
      pslverr_o = table_err;
    end else begin
      pslverr_o = 1'b1;
    end
    if (!complete) begin
      prdata_o  = '0;
      pslverr_o = 1'b0;
    end
  end

  assign pready_o  = ready;

  // control registers
  assign swap_req  = reg_write & (paddr_i == RegSwap) & pwdata_i[0];
  assign irq_clear = (reg_write && (paddr_i == RegIrqStatus)) ? pwdata_i[NumIrqs-1:0] : '0;

  always_comb begin
    irq_set                 = '0;
    irq_set[IrqAlignLost]   = align_lost;
    irq_set[IrqSwapDone]    = swap_done;
    irq_set[IrqSwapRefused] = swap_refused;
    irq_set[IrqReadoutDrop] = mon_irq_i;
    irq_set[IrqSpyDrop]     = spy_irq_i;
  end

  // interrupt status and its output, registered from the next values
  always_comb begin
    irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
    irq_enable_d = irq_enable_q;
    if (reg_write && paddr_i == RegIrqEnable) begin
      irq_enable_d = pwdata_i[NumIrqs-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      link_en_q     <= '1;
      threshold_q   <= ThresholdReset;
      loss_q        <= LossReset;
      irq_status_q  <= '0;
      irq_enable_q  <= '0;
      irq_q         <= 1'b0;
      event_count_q <= '0;
      spy_ctrl_q    <= '0;
      spy_tag_q     <= '0;
      spy_every_q   <= '0;
      spy_restart_q <= 1'b0;
    end else begin
      spy_restart_q <= reg_write && paddr_i == RegSpyEvery;
      if (reg_write) begin
        unique case (paddr_i)
          RegCtrl:   run_q <= pwdata_i[0];
          RegLinkEn: link_en_q <= pwdata_i[NumLinks-1:0];
          RegAlignCfg: begin
            threshold_q <= pwdata_i[LinkW-1:0];
            loss_q      <= pwdata_i[LossLsb+:LossW];
          end
          RegSpyCtrl: spy_ctrl_q <= '{spare: '0, select: pwdata_i[$bits(spy_cause_t)-1:0]};
          RegSpyTag: spy_tag_q <= pwdata_i[TagW-1:0];
          RegSpyEvery: spy_every_q <= pwdata_i[SpyEveryW-1:0];
          default:   ;
        endcase
      end

      // a bit set in the cycle of its clear stays set
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);

      if (event_start) begin
        event_count_q <= event_count_q + 1'b1;
      end
    end
  end

  assign irq_o = irq_q;
  assign spy_select_o = spy_ctrl_q.select;
  assign spy_tag_o = spy_tag_q;
  assign spy_every_o = spy_every_q;
  assign spy_restart_o = spy_restart_q;
  assign link_enable_o = link_en_q;
  assign align_threshold_o = threshold_q;

  gct_seq #(
      .LossW(LossW)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (run_q),
      .loss_i         (loss_q),
      .vote_i         (vote_i),
      .active_bank_i  (event_bank),
      .lnk_rpt_valid_i(lnk_rpt_valid_i),
      .lnk_rpt_event_i(lnk_rpt_event_i),
      .lnk_err_i      (lnk_err_i),
      .win_o          (win_o),
      .aligned_o      (aligned),
      .slot_start_o   (slot_start),
      .event_start_o  (event_start),
      .align_lost_o   (align_lost),
      .bank_busy_o    (bank_busy)
  );

  gct_const_regs #(
      .NumTypes(NumTypes)
  ) u_const_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .capture_i        (psel_i),
      .access_i         (complete & table_window),
      .write_i          (pwrite_i),
      .addr_i           (paddr_i),
      .wdata_i          (pwdata_i),
      .rdata_o          (table_rdata),
      .err_o            (table_err),
      .swap_req_i       (swap_req),
      .running_i        (aligned),
      .slot_start_i     (slot_start),
      .bank_busy_i      (bank_busy),
      .active_o         (active_bank),
      .event_bank_o     (event_bank),
      .pending_o        (swap_pending),
      .shadow_writable_o(shadow_writable),
      .check_code_o     (check_code),
      .swap_done_o      (swap_done),
      .swap_refused_o   (swap_refused),
      .const_wr_o       (const_wr_o)
  );

  // write strobes and protection bits are ignored, every write is a full word
  logic unused_apb;
  assign unused_apb = ^{pstrb_i, pprot_i};

  `GCT_ASSERT(pslverr_only_on_ready, pslverr_o |-> pready_o)
  `GCT_ASSERT(mon_valid_held, mon_req_o.valid && !mon_rsp_i.ready |=> mon_req_o.valid && $stable
                              (mon_req_o.addr) && $stable(mon_req_o.write))
  `GCT_ASSERT(mon_ready_only_on_request, mon_rsp_i.ready |-> mon_req_o.valid)
  `GCT_ASSERT(mon_request_in_access, mon_req_o.valid |-> access && counter_window)
  `GCT_ASSERT(response_decode_current, access |-> reg_window_q == reg_window
                                                  && counter_window_q == counter_window
                                                  && table_window_q == table_window
                                                  && reg_err_q == reg_err)
  `GCT_ASSERT(irq_follows_status, irq_o == |(irq_status_q & irq_enable_q))
  `GCT_ASSERT(apb_stable_in_access, psel_i && !penable_i |=> !psel_i || $stable(paddr_i))

endmodule
