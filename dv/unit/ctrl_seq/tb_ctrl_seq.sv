module tb_ctrl_seq;

  import gct_pkg::*;
  import ctrl_check_pkg::*;

  localparam longint unsigned WatchdogCycles = 120_000;

  `include "unit/ctrl_seq/ctrl_bench.svh"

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
    longint unsigned set_cycle;
    int unsigned empty_before;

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

    // all other slots are found, so the forced empty runs are exactly five and two long
    u_model.slot_found_percent = 100;
    wait_cycles(SlotCycles);
    u_model.force_empty = 5;
    wait_cycles(8 * SlotCycles);
    if (!irq) fail("alignment loss not flagged");
    write(AddrIrqStatus, 32'(1 << IrqAlignLost));
    empty_before = u_model.empty_slots;
    u_model.force_empty = 2;
    wait_cycles(6 * SlotCycles);
    if (u_model.empty_slots - empty_before != 2) fail("stimulus not exactly two empty slots");
    if (irq) fail("alignment loss flagged after two empty slots");
    u_model.slot_found_percent = 90;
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

    // a majority in every cycle, the run bit set, cleared and set again back to back
    u_model.search_vote_period = 1;
    write(AddrCtrl, 32'h1);
    set_cycle = u_apb.done_cycle;
    write(AddrCtrl, 32'h0);
    write(AddrCtrl, 32'h1);
    if (u_apb.done_cycle != set_cycle + 4) fail("run bit writes not back to back");
    set_cycle = u_apb.done_cycle;
    wait_aligned();
    if (u_model.t0 != longint'(set_cycle) + 1) begin
      fail($sformatf("aligned at %0d, the run bit was set in %0d", u_model.t0, set_cycle));
    end
    wait_cycles(20 * SlotCycles);
    write(AddrCtrl, 32'h0);
    u_model.search_vote_period = 300;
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
