`include "gct_assert.svh"

module tb_stream_sink
  import gct_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned Width = ReadoutW
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             tvalid_i,
    input  logic [Width-1:0] tdata_i,
    input  logic             tlast_i,
    output logic             tready_o
);

  sink_mode_e mode = SINK_HIGH;
  int unsigned percent = 50;
  int unsigned low_min = 200;
  int unsigned low_max = 2000;
  int unsigned high_min = 20;
  int unsigned high_max = 400;
  int unsigned period = 2;
  int unsigned low_count = 1;
  longint unsigned phase;
  int unsigned left;
  bit level = 1'b1;
  bit always_high = 1'b1;
  longint unsigned cycle;
  longint unsigned window_from[$];
  longint unsigned window_to[$];

  function automatic void set_mode(sink_mode_e value);
    mode = value;
    left = 0;
    if (value != SINK_HIGH) always_high = 1'b0;
  endfunction

  function automatic void set_stretch(int unsigned low_min_value, int unsigned low_max_value,
                                      int unsigned high_min_value, int unsigned high_max_value);
    low_min  = low_min_value;
    low_max  = low_max_value;
    high_min = high_min_value;
    high_max = high_max_value;
  endfunction

  // low in the first low_count cycles of every period, counted from cycle phase
  function automatic void set_periodic(int unsigned period_value, int unsigned low_value,
                                       longint unsigned phase_value);
    period = period_value;
    low_count = low_value;
    phase = phase_value;
  endfunction

  // high in the given cycles only
  function automatic void add_window(longint unsigned from, longint unsigned to);
    window_from.push_back(from);
    window_to.push_back(to);
  endfunction

  function automatic bit in_window(longint unsigned at_cycle);
    foreach (window_from[index]) begin
      if (at_cycle >= window_from[index] && at_cycle <= window_to[index]) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial tready_o = 1'b1;

  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i) begin
    case (mode)
      SINK_RANDOM: tready_o <= urange(0, 99) < percent;
      SINK_LOW: tready_o <= 1'b0;
      SINK_WINDOWS: tready_o <= in_window(cycle + 1);
      SINK_PERIODIC: tready_o <= (cycle + 1 + period - phase % period) % period >= low_count;
      SINK_STRETCH: begin
        if (left == 0) begin
          level = !level;
          left  = level ? urange(high_min, high_max) : urange(low_min, low_max);
        end
        left--;
        tready_o <= level;
      end
      default: tready_o <= 1'b1;
    endcase
  end

  `GCT_ASSERT(HeldUntilAccepted, tvalid_i && !tready_o |=> tvalid_i)
  `GCT_ASSERT(StableUntilAccepted, tvalid_i && !tready_o |=> $stable(tdata_i) && $stable(tlast_i))
  `GCT_ASSERT(KnownWhenValid, tvalid_i |-> !$isunknown(tdata_i) && !$isunknown(tlast_i))

endmodule
