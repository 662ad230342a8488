`include "gct_assert.svh"

module gct_format_load
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the unit size is a parameter named like the package constant it defaults to
    parameter int unsigned NumLanes = gct_pkg::NumLanes,
    // verilator lint_on VARHIDDEN
    // fitted5_t in the displaced build, as the struct or a vector of its width, whose tracks
    // carry d0 into the track word
    parameter type fit_out_t = fitted_t,
    localparam int unsigned NumTracks = NumLanes * ThreadsPerLane,
    localparam int unsigned KeyW = ParW + CidW,
    localparam int unsigned StageAddrW = 1 + ThreadW
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       start_i,
    input  logic        [               1:0]           page_i,
    input  logic        [ThreadsPerLane-1:0]           keep_i        [NumLanes],
    input  logic        [         Chi2W-1:0]           q_chi2_tight_i,
    input  logic        [         Chi2W-1:0]           q_chi2_loose_i,
    input  logic        [               2:0]           q_hits_i,
    output fit_rd_t                                    ft_rd_o       [NumLanes],
    input  fit_out_t                                   ft_rd_data_i  [NumLanes],
    output logic                                       ready_o,
    output logic                                       stage_o,
    output logic        [     NumTracks-1:0]           kept_o,
    output logic        [     NumTracks-1:0][KeyW-1:0] key_o,
    input  logic                                       st_re_i,
    input  logic        [       RegionW-1:0]           st_lane_i,
    input  logic        [    StageAddrW-1:0]           st_addr_i,
    output track_word_t                                st_rdata_o
);

  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned DataPhase = 1 + ReadLatency;
  localparam int unsigned ReadyPhase = DataPhase + NumSlots;
  localparam int unsigned PhaseW = $clog2(ReadyPhase + 1);
  localparam int unsigned StageDepth = 2 ** StageAddrW;
  localparam bit FitD0 = $bits(fit_out_t) == $bits(fitted5_t);

  // window sequence, with the staging page flipped per event because empty slots skip numbers
  logic              active_q;
  logic [PhaseW-1:0] phase_q;
  logic [       1:0] page_q;
  logic              stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q  <= '0;
      page_q   <= '0;
      stage_q  <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      phase_q  <= PhaseW'(1);
      page_q   <= page_i;
      stage_q  <= !stage_q;
    end else if (active_q) begin
      active_q <= 32'(phase_q) != ReadyPhase - 1;
      phase_q  <= phase_q + 1'b1;
    end
  end

  logic               data_phase;
  logic [ThreadW-1:0] data_slot;

  always_comb begin
    data_phase = active_q && 32'(phase_q) >= DataPhase && 32'(phase_q) < ReadyPhase;
    data_slot  = ThreadW'(32'(phase_q) - DataPhase);
  end

  // read request, counted in its own register so that it leaves the unit registered
  fit_rd_t ft_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ft_rd_q <= '0;
    end else if (start_i) begin
      ft_rd_q <= '{valid: 1'b1, page: page_i, slot: '0};
    end else if (ft_rd_q.valid) begin
      ft_rd_q.valid <= 32'(ft_rd_q.slot) != NumSlots - 1;
      ft_rd_q.slot  <= ft_rd_q.slot + 1'b1;
    end
  end

  // keys, quality bits and staging of the track words
  logic        [ NumTracks-1:0]           kept_q;
  logic        [ NumTracks-1:0][KeyW-1:0] key_q;
  logic                                   ready_q;
  logic                                   st_we_q;
  logic        [StageAddrW-1:0]           st_waddr_q;
  track_word_t                            st_wdata_q [NumLanes];
  track_word_t                            st_rdata   [NumLanes];
  logic        [   RegionW-1:0]           st_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q    <= '0;
      ready_q   <= 1'b0;
      st_we_q   <= 1'b0;
      st_lane_q <= '0;
    end else begin
      if (start_i) begin
        for (int r = 0; r < NumLanes; r++) begin
          kept_q[r*NumSlots+:NumSlots] <= keep_i[r];
        end
      end
      ready_q <= active_q && 32'(phase_q) == ReadyPhase - 1;
      st_we_q <= data_phase;
      if (st_re_i) begin
        st_lane_q <= st_lane_i;
      end
    end
  end

  // the tracks without d0, and d0 beside them
  // verilator lint_off UNUSEDSIGNAL
  // the per-layer chi-square and the origins are not sent
  fitted_t               track   [NumLanes];
  // verilator lint_on UNUSEDSIGNAL
  logic signed [D0W-1:0] track_d0[NumLanes];

  for (genvar r = 0; r < NumLanes; r++) begin : g_track
    if (FitD0) begin : g_fitted
      // verilator lint_off UNUSEDSIGNAL
      fitted5_t wide;
      // verilator lint_on UNUSEDSIGNAL

      assign wide = ft_rd_data_i[r];
      assign track[r] = fitted_of(wide);
      assign track_d0[r] = wide.par.d0;
    end else begin : g_prompt
      assign track[r]    = ft_rd_data_i[r];
      assign track_d0[r] = '0;
    end
  end

  track_word_t            word     [NumLanes];
  logic        [KeyW-1:0] track_key[NumLanes];

  always_comb begin
    for (int r = 0; r < NumLanes; r++) begin
      logic signed [ParW-1:0] rinv;
      logic [ParW-1:0] magnitude;
      rinv = track[r].par.rinv;
      magnitude = rinv[ParW-1] ? ParW'(-rinv) : ParW'(rinv);
      track_key[r] = {magnitude, track[r].cid};
      word[r] = '{
          rinv: track[r].par.rinv,
          phi0: track[r].par.phi0,
          tanl: track[r].par.tanl,
          z0: track[r].par.z0,
          chi2: track[r].chi2,
          hit: track[r].hit,
          quality: {
            track[r].chi2 <= q_chi2_tight_i,
            track[r].chi2 <= q_chi2_loose_i,
            3'($countones(track[r].hit)) >= q_hits_i
          },
          cid: track[r].cid,
          d0: track_d0[r],
          spare: '0
      };
    end
  end

  always_ff @(posedge clk_i) begin
    st_waddr_q <= {stage_q, data_slot};
    st_wdata_q <= word;
    for (int r = 0; r < NumLanes; r++) begin
      for (int k = 0; k < NumSlots; k++) begin
        if (data_phase && 32'(data_slot) == k) begin
          key_q[r*NumSlots+k] <= track_key[r];
        end
      end
    end
  end

  for (genvar r = 0; r < NumLanes; r++) begin : g_lane
    assign ft_rd_o[r] = ft_rd_q;

    gct_ram_1r1w #(
        .Width($bits(track_word_t)),
        .Depth(StageDepth)
    ) u_stage (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (st_we_q),
        .waddr_i(st_waddr_q),
        .wdata_i(st_wdata_q[r]),
        .re_i   (st_re_i && st_lane_i == RegionW'(r)),
        .raddr_i(st_addr_i),
        .rdata_o(st_rdata[r])
    );
  end

  assign ready_o = ready_q;
  assign stage_o = stage_q;
  assign kept_o  = kept_q;
  assign key_o   = key_q;

  always_comb begin
    st_rdata_o = st_rdata[0];
    for (int r = 1; r < NumLanes; r++) begin
      if (st_lane_q == RegionW'(r)) begin
        st_rdata_o = st_rdata[r];
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT_INIT(fitted_record_known,
                   $bits(fit_out_t) == $bits(fitted_t) || $bits(fit_out_t) == $bits(fitted5_t))
  `GCT_ASSERT(start_while_idle, start_i |-> !active_q)
  `GCT_ASSERT(read_in_phase,
              ft_rd_q.valid == (active_q && 32'(phase_q) >= 1 && 32'(phase_q) <= NumSlots))
  `GCT_ASSERT(read_position,
              ft_rd_q.valid |-> ft_rd_q.slot == ThreadW'(phase_q - 1'b1) && ft_rd_q.page == page_q)
  `GCT_ASSERT(read_lane_in_range, st_re_i |-> 32'(st_lane_i) < NumLanes)
  // verilator lint_on SYNCASYNCNET

endmodule
