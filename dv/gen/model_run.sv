// the reference model alone, not the chip, writing the same track log as the bench with +TRACKS
module model_run;
  import gct_pkg::*;
  import gct_model_pkg::*;

  localparam int unsigned AlignThreshold = 13;

  gct_model model;
  int events;
  longint totals[string];

  function automatic void fail(string what);
    $display("FAIL %s", what);
    $finish(1);
  endfunction

  // every enabled link sends its header in cycle 0 and its trailer in cycle 71
  function automatic slot_in frame_event(bit [TagW-1:0] tag, stub_word_t stubs[NumLinks][$],
                                         int cycles[NumLinks][$]);
    slot_in in;
    in = new();
    in.enable = '1;
    in.threshold = AlignThreshold;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      in.put_header(link, 0, tag);
      foreach (stubs[link][index]) in.put_stub(link, cycles[link][index], stubs[link][index]);
      in.put_trailer(link, SlotCycles - 1, model.crc32(32'(tag), stubs[link]));
    end
    return in;
  endfunction

  // comma-separated list of a plusarg, one value per seed type
  function automatic bit type_list(string name, output int values[$]);
    string text, item;
    values = {};
    if (!$value$plusargs({name, "=%s"}, text)) return 1'b0;
    item = "";
    for (int index = 0; index <= text.len(); index++) begin
      if (index == text.len() || text.getc(index) == ",") begin
        values.push_back(item.atoi());
        item = "";
      end else begin
        item = {item, string'(text.getc(index))};
      end
    end
    if (values.size() != model.num_types)
      fail($sformatf("+%s needs %0d values", name, model.num_types));
    return 1'b1;
  endfunction

  // quotas, weights and caps given as plusargs replace the defaults in both banks
  function automatic void override_constants();
    const_bank_t bank;
    disp_bank_t disp;
    int values[$];
    int cap;
    bank = model.bank[0];
    if (type_list("WEIGHT", values)) foreach (values[s]) bank.weight[s] = WeightW'(values[s]);
    if (type_list("MATCH_QUOTA", values)) begin
      for (int unsigned r = 0; r < NumRegions; r++)
        foreach (values[s]) bank.match_quota[r][s] = MatchQuotaW'(values[s]);
    end
    if (type_list("FIT_QUOTA", values)) begin
      for (int unsigned r = 0; r < NumRegions; r++)
        foreach (values[s]) bank.fit_quota[r][s] = FitQuotaW'(values[s]);
    end
    if ($value$plusargs("REGION_CAP=%d", cap)) begin
      for (int unsigned r = 0; r < NumRegions; r++) bank.region_cap[r] = RegionCapW'(cap);
    end
    model.set_const(1'b0, bank);
    model.set_const(1'b1, bank);

    // d0 prior of the displaced build, one value per seed type
    disp = model.disp[0];
    if (type_list("COV_INIT_D0", values)) begin
      if (model.build != BUILD_DISPLACED) fail("+COV_INIT_D0 needs +BUILD=displaced");
      foreach (values[s]) disp.cov_init_d0[s] = CovW'(values[s]);
    end
    model.set_disp(1'b0, disp);
    model.set_disp(1'b1, disp);
  endfunction

  function automatic string origin_text(stub_t stub);
    return $sformatf("%0d:%0d", stub.origin.link, stub.origin.cycle);
  endfunction

  // seeds, candidates, admitted and sent tracks of one event by canonical ID, for diagnosis
  function automatic void trace_slot(int file, slot_out out);
    if (file == 0 || !out.valid) return;
    $fdisplay(file, "event %03x", out.tag);
    foreach (out.seeds[region, stype]) begin
      int unsigned inner_mem, outer_mem;
      inner_mem = model.seed_mem(region, stype, 1'b0);
      outer_mem = model.seed_mem(region, stype, 1'b1);
      foreach (out.seeds[region][stype][index]) begin
        seed_t seed;
        string third;
        seed = out.seeds[region][stype][index];
        third = "-";
        if (SeedLayers[stype].triplet) begin
          third = origin_text(out.mem[region * MemsPerRegion + mem_of_layer(
              SeedLayers[stype].third, 1'b0)][out.seeds3[region][stype][index].third_addr]);
        end
        $fdisplay(file, "seed %0d %0d %0d %s %s %s", region, stype, index,
                  origin_text(out.mem[inner_mem][seed.inner_addr]),
                  origin_text(out.mem[outer_mem][seed.outer_addr]), third);
      end
      if (out.pair_trunc[region][stype] + out.match_trunc[region][stype] > 0)
        $fdisplay(file, "trunc %0d %0d %0d %0d", region, stype, out.pair_trunc[region][stype],
                  out.match_trunc[region][stype]);
    end
    foreach (out.cands[region, index]) begin
      cand_t cand;
      string text;
      cand = out.cands[region][index];
      text = "";
      for (int unsigned layer = 0; layer < NumLayers; layer++)
        text = {text, " ", cand.hit[layer] ? origin_text(cand.stub[layer]) : "-"};
      $fdisplay(file, "cand %0d %0d %0d%s", region, cand.cid.stype, cand.cid.index, text);
    end
    foreach (out.lane[region, slot]) begin
      if (out.lane[region][slot].valid)
        $fdisplay(file, "lane %0d %0d %0d %0d", region, out.lane[region][slot].cid.stype,
                  out.lane[region][slot].cid.index, out.removed[region][slot]);
    end
  endfunction

  function automatic void log_slot(int file, slot_out out);
    if (!out.valid) return;
    foreach (out.port_trunc[m]) begin
      totals["router port"] += out.port_trunc[m];
      totals["router budget"] += out.budget_trunc[m];
    end
    foreach (out.pair_trunc[region, stype]) begin
      totals["pair"] += out.pair_trunc[region][stype];
      totals["seed buffer"] += out.sbuf_trunc[region][stype];
      totals["match"] += out.match_trunc[region][stype];
      totals["fit"] += out.fit_trunc[region][stype];
    end
    foreach (out.seeds[region, stype]) totals["seeds"] += out.seeds[region][stype].size();
    foreach (out.cands[region]) totals["candidates"] += out.cands[region].size();
    foreach (out.guests[region]) begin
      totals["guests"] += out.guests[region];
      totals["merges"] += out.merges[region];
      totals["duplicates"] += out.dup_removed[region];
      totals["region cap"] += out.region_cap[region];
    end
    totals["overflow"] += out.overflow;
    totals["tracks"] += out.tracks;
    foreach (out.words[index]) begin
      $fdisplay(file, "%s %032h", index == 0 ? "header" : "track", out.words[index]);
    end
  endfunction

  initial begin
    string case_path, track_path, line, build_name;
    build_e build;
    int case_file, track_file, trace_file, line_number;
    bit open;
    bit [TagW-1:0] tag;
    stub_word_t stubs[NumLinks][$];
    int cycles[NumLinks][$];

    if (!$value$plusargs("CASE=%s", case_path)) fail("needs +CASE=<stub file>");
    if (!$value$plusargs("TRACKS=%s", track_path)) fail("needs +TRACKS=<track log>");
    case_file = $fopen(case_path, "r");
    if (case_file == 0) fail($sformatf("cannot open %s", case_path));
    track_file = $fopen(track_path, "w");
    if (track_file == 0) fail($sformatf("cannot open %s", track_path));

    // +BUILD=displaced runs the displaced build with its own default constants
    build = BUILD_PROMPT;
    if ($value$plusargs("BUILD=%s", build_name)) begin
      if (build_name == "displaced") build = BUILD_DISPLACED;
      else if (build_name != "prompt") fail($sformatf("unknown build %s", build_name));
    end
    trace_file = 0;
    if ($value$plusargs("TRACE=%s", line)) begin
      trace_file = $fopen(line, "w");
      if (trace_file == 0) fail($sformatf("cannot open %s", line));
    end
    model = new(build);
    override_constants();
    model.align();
    open = 1'b0;
    line_number = 0;
    while ($fgets(line, case_file) > 0) begin
      string keyword;
      int link, cycle;
      logic [63:0] word;
      logic [31:0] value;
      line_number++;
      keyword = "";
      void'($sscanf(line, "%s", keyword));
      if (keyword == "" || keyword.getc(0) == "#") continue;

      if (keyword == "event") begin
        if (open || $sscanf(line, "event %h", value) != 1)
          fail($sformatf("%s:%0d: bad event line", case_path, line_number));
        tag = value[TagW-1:0];
        foreach (stubs[index]) begin
          stubs[index].delete();
          cycles[index].delete();
        end
        open = 1'b1;
      end else if (keyword == "stub") begin
        if (!open || $sscanf(line, "stub %d %d %h", link, cycle, word) != 3 || link < 0 ||
            link >= NumLinks || cycle < 0 || cycle >= SlotCycles ||
            (cycles[link].size() > 0 && cycles[link][$] >= cycle))
          fail($sformatf("%s:%0d: bad stub line", case_path, line_number));
        stubs[link].push_back(word);
        cycles[link].push_back(cycle);
      end else if (keyword == "end") begin
        if (!open) fail($sformatf("%s:%0d: end without event", case_path, line_number));
        begin
          slot_out out;
          out = model.run_slot(frame_event(tag, stubs, cycles));
          log_slot(track_file, out);
          trace_slot(trace_file, out);
        end
        events++;
        open = 1'b0;
      end else if (keyword == "empty") begin
        slot_in quiet;
        if (open) fail($sformatf("%s:%0d: empty inside an event", case_path, line_number));
        quiet = new();
        quiet.enable = '1;
        quiet.threshold = AlignThreshold;
        log_slot(track_file, model.run_slot(quiet));
        events++;
      end else begin
        fail($sformatf("%s:%0d: unknown line", case_path, line_number));
      end
    end
    if (open) fail($sformatf("%s: event without end", case_path));
    $fclose(case_file);
    $fclose(track_file);
    if (trace_file != 0) $fclose(trace_file);
    foreach (totals[name]) $display("# %-14s %8.2f per event", name, real'(totals[name]) / events);
    $display("PASS %0d events through the reference model", events);
    $finish;
  end

endmodule
