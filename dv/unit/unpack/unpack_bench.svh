// verilog_syntax: parse-as-module-body
localparam int FrameW = 32;
localparam logic [FrameW-1:0] Poly = 32'h04C1_1DB7;

logic clk = 1'b0;
logic rst_n = 1'b0;

always #1 clk = ~clk;

// dut
stub_word_t [NumLinks-1:0] link_stub;
logic [NumLinks-1:0] link_stub_valid;
logic [NumLinks-1:0][FrameW-1:0] link_frame;
logic [NumLinks-1:0] link_frame_valid;
logic [NumLinks-1:0] link_frame_kind;
logic [NumLinks-1:0] link_enable;
logic [LinkW-1:0] align_threshold;
win_t win_unpack;
win_t win_route;
vote_t vote;
logic rpt_valid;
logic [EvtW-1:0] rpt_event;
link_err_t rpt_err[NumLinks];
logic [NumLinks-1:0] replay_valid;
stub_word_t replay_stub[NumLinks];
logic [CycleW-1:0] replay_cycle;

gct_unpack #(
    .NumLinks(NumLinks)
) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .link_stub_i       (link_stub),
    .link_stub_valid_i (link_stub_valid),
    .link_frame_i      (link_frame),
    .link_frame_valid_i(link_frame_valid),
    .link_frame_kind_i (link_frame_kind),
    .link_enable_i     (link_enable),
    .align_threshold_i (align_threshold),
    .win_unpack_i      (win_unpack),
    .win_route_i       (win_route),
    .vote_o            (vote),
    .rpt_valid_o       (rpt_valid),
    .rpt_event_o       (rpt_event),
    .rpt_err_o         (rpt_err),
    .replay_valid_o    (replay_valid),
    .replay_stub_o     (replay_stub),
    .replay_cycle_o    (replay_cycle)
);

// random numbers
int unsigned rng_state = RandomSeed;

function automatic int unsigned rnd();
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
endfunction

// crc, bit serial
function automatic logic [31:0] crc_word(logic [31:0] crc, logic [63:0] word, int bits);
  for (int i = bits - 1; i >= 0; i--) begin
    logic msb;
    msb = crc[31];
    crc = crc << 1;
    if (msb ^ word[i]) crc ^= Poly;
  end
  return crc;
endfunction

// reset, then check and drive every cycle up to the last
task automatic run(input int reset_cycles);
  drive(-1);
  repeat (reset_cycles) @(negedge clk);
  rst_n = 1'b1;
  for (int k = 0; k <= LastCycle; k++) begin
    @(negedge clk);
    check(k);
    drive(k);
  end
endtask
