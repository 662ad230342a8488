module tb_ctrl_seq;

  import gct_pkg::*;
  import ctrl_check_pkg::*;

  localparam int unsigned NumTypes = NumSeedTypes;
  localparam longint unsigned WatchdogCycles = 120_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // dut
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic        [ApbAddrW-1:0] paddr;
  logic        [ApbDataW-1:0] pwdata;
  logic        [ApbDataW-1:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       irq;
  vote_t                      vote;
  logic                       lnk_valid;
  logic        [    EvtW-1:0] lnk_event;
  link_err_t                  lnk_err         [NumLinks];
  reg_req_t                   mon_req;
  reg_rsp_t                   mon_rsp;
  logic        [NumLinks-1:0] link_enable;
  logic        [   LinkW-1:0] align_threshold;
  win_t                       win             [NumSteps];
  const_bank_t                cfg             [       2];

  // the monitor answers counter accesses with zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_rsp <= '0;
    end else begin
      mon_rsp.ready <= mon_req.valid & !mon_rsp.ready;
      mon_rsp.rdata <= '0;
      mon_rsp.err   <= 1'b0;
    end
  end

  gct_ctrl #(
      .NumTypes(NumTypes),
      .Build   (BUILD_PROMPT)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          ('1),
      .pprot_i          ('0),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .irq_o            (irq),
      .vote_i           (vote),
      .lnk_rpt_valid_i  (lnk_valid),
      .lnk_rpt_event_i  (lnk_event),
      .lnk_err_i        (lnk_err),
      .mon_irq_i        (1'b0),
      .mon_req_o        (mon_req),
      .mon_rsp_i        (mon_rsp),
      .link_enable_o    (link_enable),
      .align_threshold_o(align_threshold),
      .win_o            (win),
      .cfg_o            (cfg)
  );

  ctrl_apb_master u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  task automatic fail(input string what);
    $display("FAIL %s (cycle %0d)", what, u_apb.cycle);
    $fatal(1);
  endtask

  ctrl_model #(
      .NumTypes(NumTypes)
  ) u_model (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .prdata_i   (prdata),
      .pready_i   (pready),
      .pslverr_i  (pslverr),
      .irq_i      (irq),
      .win_i      (win),
      .cfg_i      (cfg),
      .vote_o     (vote),
      .lnk_valid_o(lnk_valid),
      .lnk_event_o(lnk_event),
      .lnk_err_o  (lnk_err)
  );

  always @(posedge clk) begin
    if (u_apb.cycle > WatchdogCycles) fail("watchdog");
  end

  task automatic read_check(input logic [15:0] addr, input logic [31:0] expected_data);
    logic [31:0] rdata;
    logic err;
    u_apb.transfer(1'b0, addr, '0, rdata, err);
    if (err || rdata !== expected_data) begin
      fail($sformatf("read %04h: %08h, expected %08h", addr, rdata, expected_data));
    end
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    u_apb.transfer(1'b1, addr, data, rdata, err);
    if (err) fail($sformatf("write %04h refused", addr));
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_aligned();
    while (!u_model.aligned) @(posedge clk);
  endtask

  task automatic wait_drained();
    while (u_model.aligned || u_model.slot_waiting || longint'(u_apb.cycle) <= u_model.last_emit) begin
      @(posedge clk);
    end
  endtask

  // reads of the event count stay clear of slot votes
  task automatic wait_mid_slot();
    while (!u_model.aligned || (longint'(u_apb.cycle) - u_model.t0) % SlotCycles != 20) begin
      @(posedge clk);
    end
  endtask

  initial begin
    longint next_slot;
    longint unsigned release_cycle;

    // votes before the run bit are ignored
    u_model.search_vote_period = 40;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(600);
    read_check(AddrStatus, 32'(1 << StWritable));
    read_check(AddrEventCount, '0);

    // alignment, empty slots and the event number wrap
    write(AddrAlignCfg, 32'h0000_030D);
    write(AddrIrqEnable, 32'(1 << IrqAlignLost));
    u_model.search_vote_period = 300;
    wait_cycles(20);
    write(AddrCtrl, 32'h1);
    wait_aligned();
    read_check(AddrStatus, 32'(1 << StAligned | 1 << StWritable));
    $display("aligned at %0d", u_model.t0);
    wait_cycles(40 * SlotCycles);
    u_model.force_empty = 5;
    wait_cycles(8 * SlotCycles);
    if (!irq) fail("alignment loss not flagged");
    write(AddrIrqStatus, 32'(1 << IrqAlignLost));
    u_model.force_empty = 2;
    wait_cycles(6 * SlotCycles);
    if (irq) fail("alignment loss flagged after two empty slots");
    wait_cycles(230 * SlotCycles);
    wait_mid_slot();
    read_check(AddrEventCount, u_model.events_started);

    // clear the run bit with events in flight and set it again at once
    write(AddrCtrl, 32'h0);
    u_model.search_vote_period = 30;
    write(AddrCtrl, 32'h1);
    read_check(AddrStatus, 32'(1 << StWritable));
    wait_aligned();
    $display("realigned at %0d after draining to %0d", u_model.t0, u_model.last_emit);
    wait_cycles(30 * SlotCycles);

    // clear the run bit in the cycle after a slot start, that slot still counts
    next_slot = longint'(u_apb.cycle) + 10;
    next_slot = next_slot + (SlotCycles - (next_slot - u_model.t0) % SlotCycles) % SlotCycles;
    u_model.slot_found_percent = 100;
    u_apb.wait_for_done_at(next_slot + 1);
    write(AddrCtrl, 32'h0);
    u_model.slot_found_percent = 90;
    u_model.search_vote_period = 300;
    wait_drained();
    wait_cycles(300);
    if (u_model.events_started == 0) fail("no events");

    // reset in mid-traffic, then an access in the first cycle after reset
    write(AddrCtrl, 32'h1);
    wait_aligned();
    wait_cycles(20 * SlotCycles + 33);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(5);
    fork
      read_check(AddrStatus, 32'(1 << StWritable));
      begin
        @(negedge clk);
        rst_n = 1'b1;
        release_cycle = u_apb.cycle;
      end
    join
    if (u_apb.done_cycle != release_cycle + 1 || u_apb.waits != 0) begin
      fail("access in the first cycle after reset");
    end
    read_check(AddrEventCount, '0);
    read_check(AddrCtrl, '0);
    wait_cycles(2 * LatencyCycles);

    // align again after the reset
    write(AddrIrqEnable, 32'(1 << IrqAlignLost));
    write(AddrCtrl, 32'h1);
    wait_aligned();
    wait_cycles(25 * SlotCycles);
    wait_mid_slot();
    read_check(AddrEventCount, u_model.events_started);
    write(AddrCtrl, 32'h0);
    wait_drained();
    wait_cycles(100);

    for (int s = 0; s < NumSteps; s++) begin
      if (u_model.expected[s].size() != 0) fail($sformatf("strobes of step %0d never seen", s));
    end
    $display("PASS tb_ctrl_seq, %0d alignments, %0d strobes, %0d losses, %0d register reads",
             u_model.alignments, u_model.strobes_seen, u_model.losses, u_model.register_reads);
    $finish;
  end

endmodule
