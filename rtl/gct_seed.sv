`include "gct_assert.svh"

module gct_seed
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the array size is a parameter so that the array can be built at reduced sizes
    parameter int unsigned NumRegions = 8,
    // verilator lint_on VARHIDDEN
    parameter int unsigned NumTypes   = 2
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input win_t win_seed_i,
    input const_bank_t cfg_i[2],
    input mem_stream_t stream_i[NumRegions*MemsPerRegion],
    input seed_rd_t sb_rd_i[GrantsPerCycle],
    output seed_t sb_rd_data_o[GrantsPerCycle][SeedsPerPass],
    output logic [SeedIdxW:0] sb_count_o[SeedPages][NumRegions][NumTypes],
    output logic rpt_valid_o,
    output logic [EvtW-1:0] rpt_event_o,
    output logic [TruncW-1:0] rpt_pair_trunc_o[NumRegions][NumTypes],
    output logic [TruncW-1:0] rpt_sbuf_trunc_o[NumRegions][NumTypes]
);

  localparam int unsigned NumEngines = NumRegions * NumTypes;
  localparam int unsigned EngineW = (NumEngines > 1) ? $clog2(NumEngines) : 1;
  localparam int unsigned BankW = $clog2(SeedsPerPass);
  localparam int unsigned IndexRowW = SeedIdxW - BankW;
  localparam int unsigned Rows = SeedsPerEngine / SeedsPerPass;

  // event of the current window
  logic            start;
  logic            page_q;
  logic [EvtW-1:0] event_q;

  assign start = win_seed_i.start && win_seed_i.desc.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q  <= 1'b0;
      event_q <= '0;
    end else if (start) begin
      page_q  <= win_seed_i.desc.number[0];
      event_q <= win_seed_i.desc.number;
    end
  end

  // engines
  logic                 wr_valid  [NumEngines];
  logic  [SeedIdxW-1:0] wr_index  [NumEngines];
  seed_t                wr_seed   [NumEngines];
  logic                 done      [NumEngines];
  logic  [  TruncW-1:0] pair_trunc[NumEngines];
  logic  [  TruncW-1:0] sbuf_trunc[NumEngines];

  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    for (genvar s = 0; s < NumTypes; s++) begin : g_type
      localparam int unsigned Engine = r * NumTypes + s;
      localparam seed_layers_t Layers = SeedLayers[s];
      localparam int unsigned InnerMem = r * MemsPerRegion + 32'(mem_of_layer(
          Layers.inner, Layers.half == HalfPlus
      ));
      localparam int unsigned OuterMem = r * MemsPerRegion + 32'(mem_of_layer(
          Layers.outer, Layers.half == HalfPlus
      ));

      gct_seed_engine #(
          .SeedType(s)
      ) u_engine (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .start_i     (start),
          .bank_i      (win_seed_i.desc.bank),
          .cfg_i       (cfg_i),
          .inner_i     (stream_i[InnerMem]),
          .outer_i     (stream_i[OuterMem]),
          .wr_valid_o  (wr_valid[Engine]),
          .wr_index_o  (wr_index[Engine]),
          .wr_seed_o   (wr_seed[Engine]),
          .done_o      (done[Engine]),
          .pair_trunc_o(pair_trunc[Engine]),
          .sbuf_trunc_o(sbuf_trunc[Engine])
      );
    end
  end

  // seed buffers, seed number i in bank i mod 4
  seed_t              seed_q [NumEngines][ SeedPages] [SeedsPerPass][Rows];
  logic  [SeedIdxW:0] count_q[ SeedPages][NumEngines];

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < NumEngines; e++) begin
      if (wr_valid[e]) begin
        seed_q[e][page_q][wr_index[e][BankW-1:0]][wr_index[e][SeedIdxW-1:BankW]] <= wr_seed[e];
      end
    end
  end

  // A page count is cleared by its own window start, even for an empty slot, while the
  // other page keeps the seeds that the match unit is reading.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < SeedPages; p++) begin
        for (int e = 0; e < NumEngines; e++) begin
          count_q[p][e] <= '0;
        end
      end
    end else begin
      for (int e = 0; e < NumEngines; e++) begin
        if (wr_valid[e]) begin
          count_q[page_q][e] <= {1'b0, wr_index[e]} + 1'b1;
        end
        if (win_seed_i.start) begin
          count_q[win_seed_i.desc.number[0]][e] <= '0;
        end
      end
    end
  end

  for (genvar p = 0; p < SeedPages; p++) begin : g_count_page
    for (genvar r = 0; r < NumRegions; r++) begin : g_count_region
      for (genvar s = 0; s < NumTypes; s++) begin : g_count_type
        assign sb_count_o[p][r][s] = count_q[p][r*NumTypes+s];
      end
    end
  end

  // report
  logic              rpt_valid_q;
  logic [  EvtW-1:0] rpt_event_q;
  logic [TruncW-1:0] rpt_pair_trunc_q[NumEngines];
  logic [TruncW-1:0] rpt_sbuf_trunc_q[NumEngines];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_valid_q <= 1'b0;
      rpt_event_q <= '0;
      for (int e = 0; e < NumEngines; e++) begin
        rpt_pair_trunc_q[e] <= '0;
        rpt_sbuf_trunc_q[e] <= '0;
      end
    end else begin
      rpt_valid_q <= done[0];
      if (done[0]) begin
        rpt_event_q <= event_q;
        for (int e = 0; e < NumEngines; e++) begin
          rpt_pair_trunc_q[e] <= pair_trunc[e];
          rpt_sbuf_trunc_q[e] <= sbuf_trunc[e];
        end
      end
    end
  end

  assign rpt_valid_o = rpt_valid_q;
  assign rpt_event_o = rpt_event_q;

  for (genvar r = 0; r < NumRegions; r++) begin : g_rpt_region
    for (genvar s = 0; s < NumTypes; s++) begin : g_rpt_type
      assign rpt_pair_trunc_o[r][s] = rpt_pair_trunc_q[r*NumTypes+s];
      assign rpt_sbuf_trunc_o[r][s] = rpt_sbuf_trunc_q[r*NumTypes+s];
    end
  end

  // read ports
  for (genvar g = 0; g < GrantsPerCycle; g++) begin : g_read
    logic                 read_valid_q;
    logic  [ EngineW-1:0] read_engine_q;
    logic                 read_page_q;
    logic  [SeedIdxW-1:0] read_index_q;
    seed_t                bank_data     [SeedsPerPass];
    seed_t                data_q        [SeedsPerPass];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q <= 1'b0;
      end else begin
        read_valid_q <= sb_rd_i[g].valid;
      end
    end

    always_ff @(posedge clk_i) begin
      read_engine_q <= EngineW'(32'(sb_rd_i[g].region) * NumTypes + 32'(sb_rd_i[g].tidx));
      read_page_q   <= sb_rd_i[g].page;
      read_index_q  <= sb_rd_i[g].index;
    end

    // bank m holds the one seed of index..index+3 that falls in it
    logic [BankW-1:0]    offset [SeedsPerPass];
    logic [SeedIdxW-1:0] number [SeedsPerPass];

    always_comb begin
      for (int m = 0; m < SeedsPerPass; m++) begin
        offset[m]    = BankW'(m) - read_index_q[BankW-1:0];
        number[m]    = read_index_q + SeedIdxW'(offset[m]);
        bank_data[m] = seed_q[read_engine_q][read_page_q][m][number[m][SeedIdxW-1:BankW]];
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_valid_q) begin
        for (int k = 0; k < SeedsPerPass; k++) begin
          data_q[k] <= bank_data[BankW'(read_index_q[BankW-1:0]+BankW'(k))];
        end
      end
    end

    for (genvar k = 0; k < SeedsPerPass; k++) begin : g_word
      assign sb_rd_data_o[g][k] = data_q[k];
    end

    `GCT_ASSERT(
        read_in_range,
        sb_rd_i[g].valid |-> 32'(sb_rd_i[g].region) < NumRegions && 32'(sb_rd_i[g].tidx) < NumTypes)
  end

  `GCT_ASSERT_INIT(rows_fit_index, Rows == 2 ** IndexRowW)

  for (genvar e = 0; e < NumEngines; e++) begin : g_check
    `GCT_ASSERT(engines_in_step, done[e] == done[0])
    `GCT_ASSERT(count_in_range,
                count_q[0][e] <= (SeedIdxW + 1)'(SeedsPerEngine)
                                && count_q[1][e] <= (SeedIdxW + 1)'(SeedsPerEngine))
  end

endmodule
