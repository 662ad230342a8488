`include "gct_assert.svh"

module gct_router
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // reduced sizes for unit tests and proofs override the package values
    parameter  int unsigned NumLinks      = gct_pkg::NumLinks,
    parameter  int unsigned NumRegions    = gct_pkg::NumRegions,
    parameter  int unsigned MemsPerRegion = gct_pkg::MemsPerRegion,
    // verilator lint_on VARHIDDEN
    localparam int unsigned NumMemories   = NumRegions * MemsPerRegion,
    localparam int unsigned PageW         = $clog2(MemPages)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input win_t        win_route_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the two band tables are taken from the table writes
    input const_wr_t   const_wr_i,
    // verilator lint_on UNUSEDSIGNAL

    // replay from the link buffers
    input logic       [NumLinks-1:0] replay_valid_i,
    input stub_word_t                replay_stub_i [NumLinks],
    input logic       [  CycleW-1:0] replay_cycle_i,

    // memory writes and counts
    output mem_wr_t              mem_wr_o       [NumMemories][MemBanks],
    output logic    [ PageW-1:0] mem_wr_page_o,
    output logic                 mem_cnt_valid_o,
    output logic    [CountW-1:0] mem_cnt_o      [NumMemories],

    // report
    output logic              rpt_valid_o,
    output logic [  EvtW-1:0] rpt_event_o,
    output logic [TruncW-1:0] rpt_port_trunc_o  [NumMemories],
    output logic [TruncW-1:0] rpt_budget_trunc_o[NumMemories],
    output logic [TruncW-1:0] rpt_unrouted_o
);

  localparam int unsigned NumStages = 6;
  localparam int unsigned NumRegionsMax = 1 << RegionW;
  localparam int unsigned EdgeW = PhiLocalW + 1;
  localparam int unsigned BandW = ZW + 1;
  localparam int unsigned LinkCountW = $clog2(NumLinks + 1);
  localparam int unsigned SplitLayers = 2;

  // upper phi bits of a secondary copy, +16384 in the region below and -16384 in the one above
  localparam logic [1:0] PrefixBelow = 2'b01;
  localparam logic [1:0] PrefixAbove = 2'b11;

  // stage numbers
  localparam int unsigned StageDecode = 0;
  localparam int unsigned StageUnrouted = 2;
  localparam int unsigned StageCount = 3;
  localparam int unsigned StageWrite = 4;
  localparam int unsigned StageOut = 5;

  typedef struct packed {
    logic            valid;
    logic            first;
    logic            last;
    logic [EvtW-1:0] number;
  } marker_t;

  // band tables of both banks
  logic [PhiLocalW-2:0] edge_band;
  logic [       ZW-2:0] z_band;

  gct_table_copy #(
      .Table  (TBL_EDGE_BAND),
      .Width  (PhiLocalW - 1),
      .RowBits(0),
      .ColBits(0),
      .Default(gct_const_pkg::DefaultConsts.edge_band)
  ) u_edge_band (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (win_route_i.desc.bank),
      .banks_o   (),
      .table_o   (edge_band)
  );

  gct_table_copy #(
      .Table  (TBL_Z_BAND),
      .Width  (ZW - 1),
      .RowBits(0),
      .ColBits(0),
      .Default(gct_const_pkg::DefaultConsts.z_band)
  ) u_z_band (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (win_route_i.desc.bank),
      .banks_o   (),
      .table_o   (z_band)
  );

  // event setup, latched from the bank in the window start cycle
  logic                 setup_q;
  logic [     EvtW-1:0] setup_number_q;
  logic [PhiLocalW-2:0] setup_edge_q;
  logic [       ZW-2:0] setup_band_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q        <= 1'b0;
      setup_number_q <= '0;
      setup_edge_q   <= '0;
      setup_band_q   <= '0;
    end else begin
      setup_q <= win_route_i.start;
      if (win_route_i.start) begin
        setup_number_q <= win_route_i.desc.number;
        setup_edge_q   <= edge_band;
        setup_band_q   <= z_band;
      end
    end
  end

  // event limits and the arrival cycle count
  // They switch one cycle before the first replayed cycle, which is after the last cycle
  // of the previous event even when windows are back to back.
  logic                     in_active_q;
  logic        [CycleW-1:0] in_cycle_q;
  logic        [  EvtW-1:0] in_number_q;
  logic        [ EdgeW-1:0] edge_low_q;
  logic        [ EdgeW-1:0] edge_high_q;
  logic signed [ BandW-1:0] band_minus_q;
  logic signed [ BandW-1:0] band_plus_q;
  logic                     in_last;

  assign in_last = in_active_q && 32'(in_cycle_q) == SlotCycles - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_active_q  <= 1'b0;
      in_cycle_q   <= '0;
      in_number_q  <= '0;
      edge_low_q   <= '0;
      edge_high_q  <= '0;
      band_minus_q <= '0;
      band_plus_q  <= '0;
    end else if (setup_q) begin
      in_active_q  <= 1'b1;
      in_cycle_q   <= '0;
      in_number_q  <= setup_number_q;
      edge_low_q   <= EdgeW'(setup_edge_q);
      edge_high_q  <= EdgeW'(1 << PhiLocalW) - EdgeW'(setup_edge_q);
      band_minus_q <= BandW'(setup_band_q);
      band_plus_q  <= -BandW'(setup_band_q);
    end else if (in_active_q) begin
      in_active_q <= !in_last;
      in_cycle_q  <= in_cycle_q + CycleW'(1);
    end
  end

  // pipeline markers
  marker_t marker[NumStages];
  marker_t marker_q[1:NumStages-1];

  assign marker[StageDecode] = '{
          valid: in_active_q,
          first: in_active_q && in_cycle_q == '0,
          last: in_last,
          number: in_number_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s < NumStages; s++) begin
        marker_q[s] <= '0;
      end
    end else begin
      for (int s = 1; s < NumStages; s++) begin
        marker_q[s] <= marker[s-1];
      end
    end
  end

  for (genvar s = 1; s < NumStages; s++) begin : gen_marker
    assign marker[s] = marker_q[s];
  end

  // decode: destination regions and memories of every stub
  logic [NumLinks-1:0][NumRegionsMax-1:0] region_mask_d, region_mask_q;
  logic [NumLinks-1:0][gct_pkg::MemsPerRegion-1:0] mem_mask_d, mem_mask_q;
  logic [NumLinks-1:0] unrouted_d, unrouted_q;
  stub_t                             copy_d [NumLinks];
  logic  [NumLinks-1:0][RegionW-1:0] home_d;

  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      // verilator lint_off UNUSEDSIGNAL
      // module id and spare bits go to no memory
      stub_word_t                 stub;
      // verilator lint_on UNUSEDSIGNAL
      logic       [  RegionW-1:0] home;
      logic       [PhiLocalW-1:0] local_phi;
      logic                       routed;
      logic                       copy_below;
      logic                       copy_above;
      logic                       half_minus;
      logic                       half_plus;

      stub             = replay_stub_i[l];
      home             = stub.phi[PhiW-1:PhiLocalW];
      local_phi        = stub.phi[PhiLocalW-1:0];
      routed           = in_active_q && replay_valid_i[l] && 32'(stub.layer) < NumLayers;

      copy_below       = EdgeW'(local_phi) < edge_low_q;
      copy_above       = EdgeW'(local_phi) >= edge_high_q;
      half_minus       = BandW'(stub.z) < band_minus_q;
      half_plus        = BandW'(stub.z) >= band_plus_q;

      region_mask_d[l] = '0;
      if (routed) begin
        region_mask_d[l][home] = 1'b1;
        if (copy_below) region_mask_d[l][home-RegionW'(1)] = 1'b1;
        if (copy_above) region_mask_d[l][home+RegionW'(1)] = 1'b1;
      end

      mem_mask_d[l] = '0;
      if (32'(stub.layer) < SplitLayers) begin
        mem_mask_d[l][mem_of_layer(stub.layer, 1'b0)] = half_minus;
        mem_mask_d[l][mem_of_layer(stub.layer, 1'b1)] = half_plus;
      end else begin
        mem_mask_d[l][mem_of_layer(stub.layer, 1'b0)] = 1'b1;
      end

      unrouted_d[l] = in_active_q && replay_valid_i[l] && !routed;

      copy_d[l] = '{
          phi: {copy_below ? PrefixBelow : PrefixAbove, local_phi},
          z: stub.z,
          r: stub.r,
          bend: stub.bend,
          origin: '{link: LinkW'(l), cycle: replay_cycle_i},
          primary: 1'b0
      };
      home_d[l] = home;
    end
  end

  // copies travel to the write stage beside the requests
  stub_t                             copy_q[1:StageWrite] [NumLinks];
  logic  [NumLinks-1:0][RegionW-1:0] home_q[1:StageWrite];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_mask_q <= '0;
      mem_mask_q    <= '0;
      unrouted_q    <= '0;
    end else begin
      region_mask_q <= region_mask_d;
      mem_mask_q    <= mem_mask_d;
      unrouted_q    <= unrouted_d;
    end
  end

  always_ff @(posedge clk_i) begin
    copy_q[1] <= copy_d;
    home_q[1] <= home_d;
    for (int s = 2; s <= StageWrite; s++) begin
      copy_q[s] <= copy_q[s-1];
      home_q[s] <= home_q[s-1];
    end
  end

  stub_t                             write_copy [NumLinks];
  logic  [NumLinks-1:0][RegionW-1:0] write_home;

  assign write_copy = copy_q[StageWrite];
  assign write_home = home_q[StageWrite];

  // memories
  // A reduced build keeps the first memories of each region. Copies to the others are dropped
  // without a count, so only the full size meets the specification.
  for (genvar m = 0; m < NumMemories; m++) begin : gen_mem
    localparam int unsigned Region = m / MemsPerRegion;
    localparam int unsigned Index = m % MemsPerRegion;

    logic [NumLinks-1:0] req;
    logic [NumLinks-1:0] primary;
    logic [NumLinks-1:0] upper;

    for (genvar l = 0; l < NumLinks; l++) begin : gen_req
      assign req[l]     = region_mask_q[l][Region] && mem_mask_q[l][Index];
      assign primary[l] = home_q[1][l] == RegionW'(Region);
      assign upper[l]   = !copy_q[1][l].phi[PhiStoredW-1];
    end

    gct_router_mem #(
        .NumLinks(NumLinks)
    ) u_mem (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .region_i      (RegionW'(Region)),
        .req_i         (req),
        .primary_i     (primary),
        .upper_i       (upper),
        .count_valid_i (marker[StageCount].valid),
        .count_first_i (marker[StageCount].first),
        .write_valid_i (marker[StageWrite].valid),
        .write_first_i (marker[StageWrite].first),
        .write_last_i  (marker[StageWrite].last),
        .copy_i        (write_copy),
        .home_i        (write_home),
        .wr_o          (mem_wr_o[m]),
        .count_o       (mem_cnt_o[m]),
        .port_trunc_o  (rpt_port_trunc_o[m]),
        .budget_trunc_o(rpt_budget_trunc_o[m])
    );
  end

  // unrouted stubs
  logic [LinkCountW-1:0] unrouted_count_q;
  logic [    TruncW-1:0] unrouted_sum;
  logic [    TruncW-1:0] unrouted_acc_q;
  logic [    TruncW-1:0] unrouted_rpt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unrouted_count_q <= '0;
    end else begin
      unrouted_count_q <= LinkCountW'($countones(unrouted_q));
    end
  end

  assign unrouted_sum = (marker[StageUnrouted].first ? '0 : unrouted_acc_q) + TruncW'(unrouted_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unrouted_acc_q <= '0;
      unrouted_rpt_q <= '0;
    end else if (marker[StageUnrouted].valid) begin
      unrouted_acc_q <= unrouted_sum;
      if (marker[StageUnrouted].last) begin
        unrouted_rpt_q <= unrouted_sum;
      end
    end
  end

  // page, counts and report
  logic [PageW-1:0] page_q;
  logic             count_valid_q;
  logic             rpt_valid_q;
  logic [ EvtW-1:0] rpt_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q        <= '0;
      count_valid_q <= 1'b0;
      rpt_valid_q   <= 1'b0;
      rpt_event_q   <= '0;
    end else begin
      page_q        <= marker[StageWrite].number[PageW-1:0];
      count_valid_q <= marker[StageWrite].valid && marker[StageWrite].last;
      rpt_valid_q   <= count_valid_q;
      if (count_valid_q) begin
        rpt_event_q <= marker[StageOut].number;
      end
    end
  end

  assign mem_wr_page_o   = page_q;
  assign mem_cnt_valid_o = count_valid_q;
  assign rpt_valid_o     = rpt_valid_q;
  assign rpt_event_o     = rpt_event_q;
  assign rpt_unrouted_o  = unrouted_rpt_q;

  logic unused_inputs;
  assign unused_inputs = ^{win_route_i.desc.valid, win_route_i.desc.tag, win_route_i.desc.spy,
                           win_route_i.desc.link_err};

  `GCT_ASSERT_INIT(one_bank_per_rank, MemBanks == PortLimit)
  `GCT_ASSERT(replay_in_step, in_active_q |-> replay_cycle_i == in_cycle_q)
  `GCT_ASSERT(start_after_last_cycle,
              win_route_i.start |-> !in_active_q || 32'(in_cycle_q) >= SlotCycles - 2)
  `GCT_ASSERT(valid_only_in_window, replay_valid_i != '0 |-> in_active_q)
  `GCT_ASSERT(counts_with_last_write, mem_cnt_valid_o |-> marker[StageOut].last)

endmodule
