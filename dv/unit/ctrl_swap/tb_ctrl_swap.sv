module tb_ctrl_swap;

  import gct_pkg::*;
  import ctrl_check_pkg::*;

  localparam longint unsigned WatchdogCycles = 60_000;

  `include "unit/ctrl_seq/ctrl_bench.svh"

  // table entries outside the constants check, for writes during traffic
  int unsigned free_offsets[$];

  function automatic bit checked_entry(input entry_t e);
    return (e.kind == K_WEIGHT && e.i < int'(NumTypes))
        || (e.kind == K_FIT_QUOTA && e.j < int'(NumTypes)) || e.kind == K_REGION_CAP;
  endfunction

  logic last_err;

  task automatic access (input logic write, input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    u_apb.transfer(write, addr, data, rdata, last_err);
  endtask

  task automatic table_write(input logic b, input int unsigned offset, input logic [31:0] data);
    access (1'b1, TableBase + BankStride * 16'(b) + 16'(offset), data);
  endtask

  task automatic random_access();
    int unsigned offset;
    offset = free_offsets[$urandom_range(0, free_offsets.size()-1)];
    case ($urandom_range(
        0, 3
    ))
      0: access (1'b0, AddrStatus, '0);
      1: access (1'b0, TableBase + BankStride * 16'($urandom_range(0, 1)) + 16'(offset), '0);
      default: table_write(1'($urandom_range(0, 1)), offset, $urandom);
    endcase
  endtask

  // random transfers until the given cycle, leaving the bus idle for a scheduled transfer
  task automatic traffic_until(input longint unsigned target);
    while (u_apb.cycle + 6 < target) random_access();
    while (u_apb.cycle + 2 < target) @(posedge clk);
  endtask

  function automatic longint unsigned next_slot(input longint unsigned after);
    longint unsigned c;
    c = after;
    while ((longint'(c) - u_model.t0) % SlotCycles != 0) c++;
    return c;
  endfunction

  // swap request completing in the given cycle
  task automatic swap_at(input longint unsigned target);
    traffic_until(target);
    u_apb.wait_for_done_at(target);
    access (1'b1, AddrSwap, 32'h1);
    if (u_apb.done_cycle != target) fail("swap request off schedule");
  endtask

  task automatic wait_not_pending();
    repeat (2) @(posedge clk);
    while (u_model.pending) random_access();
    repeat (4) @(posedge clk);
  endtask

  // writes to the old bank around the cycle of its last release, either in that cycle
  // or in the cycle after
  task automatic probe_release(input logic b, input bit in_release_cycle);
    longint unsigned last;
    last = longint'(u_model.last_release(b));
    if (last <= u_apb.cycle + 20) fail("release already passed");
    traffic_until(last - 3);
    u_apb.wait_for_done_at(last - 3);
    access (1'b0, AddrStatus, '0);
    if (in_release_cycle) begin
      u_apb.wait_for_done_at(last);
      table_write(b, free_offsets[0], $urandom);
      if (!last_err || u_apb.done_cycle != last) fail("write in the release cycle not refused");
      access (1'b0, AddrStatus, '0);
    end else begin
      u_apb.wait_for_done_at(last - 1);
      access (1'b0, AddrStatus, '0);
      table_write(b, free_offsets[1], $urandom);
      if (last_err || u_apb.done_cycle != last + 1) fail("write after the release refused");
    end
  endtask

  initial begin
    longint unsigned c;
    const_bank_t bad;

    build_table_map();
    foreach (table_map[offset]) begin
      if (!checked_entry(table_map[offset])) free_offsets.push_back(offset);
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // align with traffic on the bus
    access (1'b1, AddrIrqEnable, 32'(1 << IrqSwapDone | 1 << IrqSwapRefused));
    u_model.slot_found_percent = 90;
    u_model.search_vote_period = 100;
    access (1'b1, AddrCtrl, 32'h1);
    while (!u_model.aligned) random_access();
    traffic_until(u_apb.cycle + 20 * SlotCycles);
    $display("aligned at %0d", u_model.t0);

    // request in the last cycle of a slot, effective a slot later
    c = next_slot(u_apb.cycle + 40);
    swap_at(c - 1);
    traffic_until(c + SlotCycles + 10);
    if (u_model.active != 1'b1 || u_model.swaps_done != 1) fail("first swap");
    probe_release(1'b0, 1'b1);

    // request in the first cycle of a slot, effective a slot later
    c = next_slot(u_apb.cycle + 40);
    swap_at(c);
    traffic_until(c + SlotCycles + 10);
    if (u_model.active != 1'b0 || u_model.swaps_done != 2) fail("second swap");
    probe_release(1'b1, 1'b0);

    // three cycles before a slot start is in time, two is not
    c = next_slot(u_apb.cycle + 40);
    swap_at(c - 3);
    wait_not_pending();
    c = next_slot(u_apb.cycle + 40);
    swap_at(c - 2);
    wait_not_pending();

    // a request while one is pending is ignored
    c = next_slot(u_apb.cycle + 40);
    swap_at(c - 20);
    access (1'b1, AddrSwap, 32'h1);
    access (1'b1, AddrSwap, 32'h1);
    wait_not_pending();
    if (u_model.swaps_done != 5)
      fail($sformatf("swap count %0d after the ignored requests", u_model.swaps_done));
    $display("swaps at slot boundaries done, %0d table writes, %0d refused", u_model.table_writes,
             u_model.table_refusals);

    // refused swaps, one per check code, once the shadow bank is free
    for (int code = 1; code <= 4; code++) begin
      // the model records the last restoring write at the edge where its transfer returns
      traffic_until(longint'(u_model.last_release(!u_model.active)) + 4);
      @(posedge clk);
      bad = u_model.bank[!u_model.active];
      case (code)
        1: bad.fit_quota[2][1] = 4'd13 - bad.fit_quota[2][0];
        2: bad.weight[0] = 4'd0;
        3: bad.region_cap[4] = bad.region_cap[4] + 7'd1;
        default: begin
          // search the weights of types 0 and 1, because those that fail only the share rule
          // move with the default weights
          for (int w = 1; w <= 15 && check_code(bad, NumTypes) != 4; w++) begin
            for (int v = 1; v <= 15 && check_code(bad, NumTypes) != 4; v++) begin
              bad.weight[0] = 4'(w);
              bad.weight[1] = 4'(v);
            end
          end
        end
      endcase
      if (check_code(bad, NumTypes) != code) begin
        fail($sformatf("test constants give code %0d, not %0d", check_code(bad, NumTypes), code));
      end
      table_write(!u_model.active, 'hE00 + 64 * 2 + 4, 32'(bad.fit_quota[2][1]));
      table_write(!u_model.active, 'h40, 32'(bad.weight[0]));
      table_write(!u_model.active, 'h44, 32'(bad.weight[1]));
      table_write(!u_model.active, 'h1200 + 4 * 4, 32'(bad.region_cap[4]));
      c = next_slot(u_apb.cycle + 20);
      swap_at(c - 10);
      traffic_until(c + 20);
      access (1'b0, AddrStatus, '0);
      access (1'b1, AddrIrqStatus, 32'hF);
      bad = gct_const_pkg::DefaultConsts;
      table_write(!u_model.active, 'hE00 + 64 * 2 + 4, 32'(bad.fit_quota[2][1]));
      table_write(!u_model.active, 'h40, 32'(bad.weight[0]));
      table_write(!u_model.active, 'h44, 32'(bad.weight[1]));
      table_write(!u_model.active, 'h1200 + 4 * 4, 32'(bad.region_cap[4]));
    end
    if (u_model.swaps_refused != 4) fail("refused swap count");

    // a swap while not running takes effect three cycles after the request
    access (1'b1, AddrCtrl, 32'h0);
    traffic_until(u_apb.cycle + 100);
    swap_at(u_apb.cycle + 10);
    traffic_until(u_apb.cycle + 10);
    if (u_model.pending || u_model.swaps_done != 6) fail("swap while not running");
    traffic_until(u_model.last_emit + 10);
    access (1'b1, AddrCtrl, 32'h1);
    while (!u_model.aligned) random_access();
    traffic_until(u_apb.cycle + 15 * SlotCycles);

    // reset with a swap pending, then an access in the first cycle after reset
    c = next_slot(u_apb.cycle + 40);
    swap_at(c - 30);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    fork
      access (1'b0, AddrStatus, '0);
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    if (u_apb.waits != 0) fail("access in the first cycle after reset waited");
    access (1'b1, AddrCtrl, 32'h1);
    while (!u_model.aligned) random_access();
    traffic_until(u_apb.cycle + 12 * SlotCycles);
    c = next_slot(u_apb.cycle + 40);
    swap_at(c - 1);
    traffic_until(c + 3 * SlotCycles);

    $display(
        "PASS tb_ctrl_swap, %0d swaps, %0d refused, %0d strobes, %0d table writes, %0d refused",
        u_model.swaps_done, u_model.swaps_refused, u_model.strobes_seen, u_model.table_writes,
        u_model.table_refusals);
    $finish;
  end

endmodule
