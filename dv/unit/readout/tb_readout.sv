module tb_readout;

  timeunit 1ns; timeprecision 1ps;

  import gct_pkg::*;

  localparam int unsigned AcceptLimit = ReadoutFifoWords - ReadoutRecordWords;
  localparam int unsigned NumRecords = 600;
  localparam int unsigned NumSpyRecords = 60;
  localparam int unsigned MaxSpyWords = 300;
  localparam int unsigned ResetCycles = 3;

  // a record is complete five cycles after it is accepted, and a packet is chosen one cycle
  // before its first word is on the port
  localparam int unsigned PriorityDelay = ReadoutRecordWords + 2;

  typedef enum int {
    PHASE_READY,
    PHASE_RANDOM,
    PHASE_LONG_STALL,
    PHASE_BURST
  } phase_e;

  typedef struct {
    logic [ReadoutW-1:0] data;
    bit                  last;
    bit                  ends;
  } spy_word_t;

  typedef struct {
    longint              accepted_at;
    logic [ReadoutW-1:0] words[ReadoutRecordWords];
  } record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // dut ports
  logic                rec_valid;
  logic [ReadoutW-1:0] rec_words  [ReadoutRecordWords];
  logic                written;
  logic                dropped;
  logic                spy_valid;
  logic                spy_pop;
  logic [ReadoutW-1:0] spy_data;
  logic                spy_last;
  logic                spy_end;
  logic                spy_done;
  logic                ro_tvalid;
  logic                ro_tready;
  logic [ReadoutW-1:0] ro_tdata;
  logic                ro_tlast;

  gct_readout u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rec_valid_i(rec_valid),
      .rec_i      (rec_words),
      .written_o  (written),
      .dropped_o  (dropped),
      .spy_valid_i(spy_valid),
      .spy_pop_o  (spy_pop),
      .spy_data_i (spy_data),
      .spy_last_i (spy_last),
      .spy_end_i  (spy_end),
      .spy_done_o (spy_done),
      .ro_tvalid_o(ro_tvalid),
      .ro_tready_i(ro_tready),
      .ro_tdata_o (ro_tdata),
      .ro_tlast_o (ro_tlast)
  );

  // model state
  longint      cycle = 0;
  int          errors = 0;
  phase_e      phase;
  int unsigned used = 0;
  int unsigned writing = 0;
  int unsigned rec_gap = 0;
  int unsigned stall_left = 0;
  int unsigned records_sent = 0;
  int unsigned records_seen = 0;
  int unsigned records_dropped = 0;
  int unsigned spy_started = 0;
  int unsigned spy_done_seen = 0;
  int unsigned segments_seen = 0;
  int unsigned spy_waits = 0;
  bit          spy_open = 1'b0;
  bit          spy_hold = 1'b0;
  record_t     rec_queue [$];
  spy_word_t   spy_source[$];
  spy_word_t   spy_expect[$];

  // port state
  bit                  in_packet = 1'b0;
  bit                  packet_spy = 1'b0;
  bit                  presented = 1'b0;
  int unsigned         packet_word = 0;
  bit                  stalled = 1'b0;
  logic [ReadoutW-1:0] stalled_data;
  logic                stalled_last;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "tb_readout failed");
  endfunction

  // stimulus
  function automatic void new_spy_record();
    int unsigned words = 1 + $urandom_range(MaxSpyWords - 1);
    int unsigned segments = (words + SpySegmentWords - 2) / (SpySegmentWords - 1);
    int unsigned left = words;
    for (int s = 0; s < segments; s++) begin
      int unsigned body = left > SpySegmentWords - 1 ? SpySegmentWords - 1 : left;
      spy_word_t head;
      head.data = {ReadoutKindSpy, 12'(spy_started), 48'(s)};
      head.last = 1'b0;
      head.ends = 1'b0;
      spy_source.push_back(head);
      for (int w = 0; w < body; w++) begin
        spy_word_t word;
        word.data = {$urandom, $urandom};
        word.last = w == body - 1;
        word.ends = word.last && s == segments - 1;
        spy_source.push_back(word);
      end
      left -= body;
    end
    spy_started++;
    spy_open = 1'b1;
  endfunction

  function automatic bit next_ready();
    case (phase)
      PHASE_READY: return 1'b1;
      PHASE_LONG_STALL: begin
        if (stall_left == 0) begin
          stall_left = $urandom_range(1) ? 1 + $urandom_range(3) : 1000 + $urandom_range(3000);
          return 1'b1;
        end
        stall_left--;
        return 1'b0;
      end
      default: return $urandom_range(2) != 0;
    endcase
  endfunction

  function automatic int unsigned next_gap();
    case (phase)
      PHASE_BURST: return ReadoutRecordWords + 1 + $urandom_range(3);
      PHASE_LONG_STALL: return ReadoutRecordWords + 1 + $urandom_range(200);
      default: return ReadoutRecordWords + 1 + $urandom_range(SlotCycles);
    endcase
  endfunction

  task automatic drive();
    rec_valid = 1'b0;
    if (records_sent < NumRecords && rec_gap == 0) begin
      rec_valid = 1'b1;
      rec_words[0] = {4'h1, 12'($urandom), 8'(records_sent), 40'({$urandom, $urandom})};
      for (int w = 1; w < ReadoutRecordWords; w++) rec_words[w] = {$urandom, $urandom};
      rec_gap = next_gap();
    end else if (rec_gap != 0) begin
      rec_gap--;
    end

    // a new spy record only once the last one has been sent, as the spy buffer does
    if (!spy_open && spy_started < NumSpyRecords && $urandom_range(400) == 0) new_spy_record();

    // the spy queue runs dry now and then
    spy_hold  = $urandom_range(15) == 0;
    spy_valid = spy_source.size() != 0 && !spy_hold;
    spy_data  = spy_source.size() != 0 ? spy_source[0].data : '0;
    spy_last  = spy_source.size() != 0 && spy_source[0].last;
    spy_end   = spy_source.size() != 0 && spy_source[0].ends;

    ro_tready = next_ready();
  endtask

  // model of one cycle, sampled before the clock edge that acts on it
  task automatic check_port();
    bit transfer = ro_tvalid && ro_tready;
    bit fifo_word = 1'b0;
    bit spy_word_end = 1'b0;

    if (stalled && !(ro_tvalid && ro_tdata === stalled_data && ro_tlast === stalled_last)) begin
      fail("stream word changed while stalled");
    end
    stalled = ro_tvalid && !ro_tready;
    stalled_data = ro_tdata;
    stalled_last = ro_tlast;

    // a packet starts: a complete readout record goes ahead of a spy segment
    if (ro_tvalid && !in_packet && !presented) begin
      presented = 1'b1;
      if (ro_tdata[63:60] == ReadoutKindSpy && rec_queue.size() != 0
          && rec_queue[0].accepted_at + PriorityDelay <= cycle) begin
        fail("spy segment sent ahead of a complete readout record");
      end
    end

    if (transfer) begin
      if (!in_packet) begin
        in_packet   = 1'b1;
        presented   = 1'b0;
        packet_word = 0;
        packet_spy  = ro_tdata[63:60] == ReadoutKindSpy;
        if (packet_spy) segments_seen++;
      end

      if (packet_spy) begin
        if (spy_expect.size() == 0) begin
          fail("spy word not offered");
        end else begin
          if (ro_tdata !== spy_expect[0].data) fail("spy word data");
          if (ro_tlast !== spy_expect[0].last) fail("spy word last");
          spy_word_end = spy_expect[0].ends;
          void'(spy_expect.pop_front());
        end
      end else begin
        fifo_word = 1'b1;
        if (rec_queue.size() == 0) begin
          fail("readout word without a record");
        end else begin
          if (ro_tdata !== rec_queue[0].words[packet_word]) fail("readout record word");
          if (ro_tlast !== (packet_word == ReadoutRecordWords - 1)) fail("readout record last");
          if (packet_word == ReadoutRecordWords - 1) begin
            void'(rec_queue.pop_front());
            records_seen++;
          end
        end
      end

      packet_word++;
      if (ro_tlast) in_packet = 1'b0;
    end

    if (spy_done !== (transfer && spy_word_end)) fail("spy done strobe");
    if (spy_done) begin
      spy_done_seen++;
      spy_open = 1'b0;
    end
    if (fifo_word) used--;
  endtask

  task automatic check_inputs();
    bit accept = rec_valid && writing == 0 && used <= AcceptLimit;

    if (written !== accept) fail("record written strobe");
    if (dropped !== (rec_valid && !accept)) fail("record dropped strobe");
    if (accept) begin
      record_t rec;
      rec.accepted_at = cycle;
      rec.words = rec_words;
      rec_queue.push_back(rec);
      used += ReadoutRecordWords;
      writing = ReadoutRecordWords;
    end else if (writing != 0) begin
      writing--;
    end
    if (rec_valid && !accept) records_dropped++;

    if (spy_pop && !spy_valid) fail("spy word popped while not valid");
    if (spy_valid && !spy_pop) spy_waits++;
    if (spy_pop && spy_valid) begin
      spy_expect.push_back(spy_source[0]);
      void'(spy_source.pop_front());
    end
  endtask

  task automatic reset_model();
    rec_queue.delete();
    spy_source.delete();
    spy_expect.delete();
    used = 0;
    writing = 0;
    spy_open = 1'b0;
    in_packet = 1'b0;
    presented = 1'b0;
    stalled = 1'b0;
  endtask

  initial begin
    longint reset_at;
    bit reset_done = 1'b0;
    rec_valid = 1'b0;
    for (int w = 0; w < ReadoutRecordWords; w++) rec_words[w] = '0;
    spy_valid = 1'b0;
    spy_data = '0;
    spy_last = 1'b0;
    spy_end = 1'b0;
    ro_tready = 1'b0;
    phase = PHASE_READY;
    reset_at = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);

      // phases by record count, with one reset in mid-traffic
      if (records_sent == NumRecords / 4) phase = PHASE_RANDOM;
      if (records_sent == NumRecords / 2) phase = PHASE_LONG_STALL;
      if (records_sent == 3 * NumRecords / 4) phase = PHASE_BURST;
      if (!reset_done && reset_at == 0 && phase == PHASE_RANDOM && spy_open && in_packet) begin
        reset_at = cycle;
        rst_n = 1'b0;
      end

      if (!rst_n) begin
        rec_valid = 1'b0;
        spy_valid = 1'b0;
        ro_tready = 1'b1;
        #0.5;
        if (ro_tvalid !== 1'b0) fail("stream valid in reset");
        if (written !== 1'b0) fail("record written in reset");
        reset_model();
        if (cycle == reset_at + ResetCycles) begin
          rst_n = 1'b1;
          reset_done = 1'b1;
        end
        cycle++;
        continue;
      end

      drive();
      if (rec_valid) records_sent++;
      #0.5;
      check_port();
      check_inputs();
      cycle++;

      if (records_sent == NumRecords && spy_started == NumSpyRecords && !spy_open
          && rec_queue.size() == 0 && !ro_tvalid && phase == PHASE_BURST) begin
        break;
      end
      if (cycle > 4_000_000) begin
        fail($sformatf("%0d records and %0d spy words still expected", rec_queue.size(),
                       spy_expect.size() + spy_source.size()));
        break;
      end
    end

    if (in_packet) fail("packet open at the end");
    if (!reset_done) fail("reset was not applied");
    if (records_dropped == 0) fail("no record was dropped");
    if (spy_waits == 0) fail("no spy word waited");
    if (errors != 0) $fatal(1, "tb_readout failed");
    $display("PASS tb_readout, %0d records (%0d dropped), %0d spy records in %0d segments",
             records_seen, records_dropped, spy_done_seen, segments_seen);
    $finish;
  end

endmodule
