// verilog_syntax: parse-as-module-body
logic                     clk;
logic                     rst_n;
win_t                     win;
const_bank_t              cfg           [             2];
mem_stream_t              stream        [   NumMemories];
seed_rd_t                 rd            [GrantsPerCycle];
seed_t                    rd_data       [GrantsPerCycle] [SeedsPerPass];
logic        [SeedIdxW:0] count         [     SeedPages] [  NumRegions] [NumTypes];
logic                     rpt_valid;
logic        [  EvtW-1:0] rpt_event;
logic        [TruncW-1:0] rpt_pair_trunc[    NumRegions] [    NumTypes];
logic        [TruncW-1:0] rpt_sbuf_trunc[    NumRegions] [    NumTypes];

const_wr_t const_wr;
logic      const_idle;

tb_const_bus u_const_bus (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .banks_i   (cfg),
    .win_start_i(win.start),
    .win_bank_i (win.desc.bank),
    .const_wr_o(const_wr),
    .idle_o    (const_idle),
    .bank_idle_o()
);

gct_seed #(
    .NumRegions(NumRegions),
    .NumTypes  (NumTypes)
) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .win_seed_i      (win),
    .const_wr_i      (const_wr),
    .stream_i        (stream),
    .sb_rd_i         (rd),
    .sb_rd_data_o    (rd_data),
    .sb_count_o      (count),
    .rpt_valid_o     (rpt_valid),
    .rpt_event_o     (rpt_event),
    .rpt_pair_trunc_o(rpt_pair_trunc),
    .rpt_sbuf_trunc_o(rpt_sbuf_trunc)
);

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

function automatic int inner_memory(int unsigned engine);
  return int'(engine / NumTypes) * MemsPerRegion + memory_of(int'(engine % NumTypes), 1'b0);
endfunction

function automatic int outer_memory(int unsigned engine);
  return int'(engine / NumTypes) * MemsPerRegion + memory_of(int'(engine % NumTypes), 1'b1);
endfunction

task automatic fail(string what);
  $display("FAIL %s", what);
  $fatal(1, "FAIL %s", what);
endtask

// the engines read their bank until the report, and a bank is loaded only after that
localparam int unsigned BankBusy = WinMatch - WinSeed;
localparam int unsigned LoadSettle = 4;

// event whose window started offset cycles before cycle c, or -1
function automatic int event_at(int c, int offset);
  for (int n = 0; n < NumEvents; n++) begin
    if (c - offset == int'(start_at[n])) begin
      return n;
    end
  end
  return -1;
endfunction

// memory streams
int stream_event;
int stream_row;

for (genvar m = 0; m < NumMemories; m++) begin : g_stream
  always @(stream_event or stream_row) begin
    mem_stream_t word;
    word = noise();
    word.valid = 1'b0;
    if (stream_event >= 0) begin
      word.valid = 1'b1;
      word.row   = RowW'(stream_row);
      word.count = CountW'(pages[stream_event][m].count);
      for (int b = 0; b < MemBanks; b++) begin
        word.entry[b] = pages[stream_event][m].entry[stream_row*MemBanks+b];
      end
    end
    stream[m] = word;
  end
end

// reset from random state with idle inputs
task automatic reset_dut();
  rst_n = 1'b0;
  cfg[0] = DefaultConsts;
  cfg[1] = DefaultConsts;
  win = '0;
  stream_event = -1;
  stream_row = 0;
  for (int g = 0; g < GrantsPerCycle; g++) begin
    rd[g] = '0;
  end
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
endtask
