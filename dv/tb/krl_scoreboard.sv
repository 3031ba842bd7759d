// Scoreboard: per-warp order, every field against the model
class krl_scoreboard;
  localparam int unsigned NumWarps = 32;

  krl_ref_model model;
  krl_accuracy accuracy;
  krl_memory memory;

  krl_hit_item pending[NumWarps][$];
  int unsigned outstanding = 0;
  int unsigned accepted = 0;
  int unsigned responded = 0;
  int unsigned discarded = 0;
  int unsigned mismatches = 0;
  int unsigned past_focus = 0;
  int unsigned status_count[16];
  int unsigned kind_count[NumKinds];
  longint unsigned last_latency = 0;
  krl_hit_item last_item;
  bit keep_returned = 0;
  krl_hit_item returned[$];
  longint unsigned latency_max = 0;
  real latency_sum = 0;

  // Set by tests that report their hits' mismatches in one line of their own, which see the
  // first held_shown_limit of them in full
  bit hold_mismatches = 0;
  int unsigned held_shown_limit = '1;
  int unsigned held_shown = 0;

  // Monotonic groups
  real group_w[int][$];
  int group_lod[int][$];

  function new(krl_memory memory);
    this.memory = memory;
    model = new();
    accuracy = new();
    foreach (status_count[i]) status_count[i] = 0;
    clear_kinds();
  endfunction

  // Hit accepted by the block
  function automatic void accept(krl_hit_item item, logic [AddrW-1:0] desc_address,
                                 krl_lod_regs_t regs, longint unsigned cycle);
    memory.read_record(item.req.rec_addr, item.record);
    memory.read_desc(desc_address, item.desc);
    item.fetch_err = memory.record_error(item.req.rec_addr);
    item.desc_err = memory.response(desc_address) [1];
    item.regs = regs;
    item.accept_cycle = cycle;
    item.predict(model, regs, item.desc, item.desc_err);
    pending[item.req.warp].push_back(item);
    outstanding++;
    accepted++;
  endfunction

  // A register write may or may not reach hits already accepted.
  function automatic void add_regs_candidate(krl_lod_regs_t regs);
    krl_hit_item item;
    for (int warp = 0; warp < NumWarps; warp++) begin
      foreach (pending[warp][i]) begin
        item = pending[warp][i];
        item.predict(model, regs, item.desc, item.desc_err);
      end
    end
  endfunction

  // Likewise a descriptor change behind an invalidate or a base write
  function automatic void add_desc_candidate(logic [TexIdW-1:0] tex_id, bit all_textures,
                                             logic [AddrW-1:0] base);
    krl_hit_item item;
    desc_words_t desc;
    bit desc_err;
    for (int warp = 0; warp < NumWarps; warp++) begin
      foreach (pending[warp][i]) begin
        item = pending[warp][i];
        if (!all_textures && item.req.tex_id != tex_id) continue;
        memory.read_desc(base + AddrW'(item.req.tex_id) * DescSize, desc);
        desc_err = memory.response(base + AddrW'(item.req.tex_id) * DescSize) [1];
        item.predict(model, item.regs, desc, desc_err);
      end
    end
  endfunction

  // Response accepted by the texture unit
  function automatic void response(krl_hit_rsp_t seen, longint unsigned cycle);
    krl_hit_item item;
    string reason, first_reason;
    int match = -1;
    if (pending[seen.warp].size() == 0) begin
      tb_error($sformatf(
               "response without a request: warp %0d lane %0d status %s",
               seen.warp,
               seen.lane,
               seen.status.name()
               ));
      return;
    end
    item = pending[seen.warp].pop_front();
    outstanding--;
    responded++;
    status_count[seen.status]++;
    if (kind_of(seen.status) < NumKinds) kind_count[kind_of(seen.status)]++;
    if (item.req.secondary && seen.w_out[31]) past_focus++;
    last_latency = cycle - item.accept_cycle;
    last_item = item;
    item.response_cycle = cycle;
    item.seen = seen;
    item.returned = 1;
    if (keep_returned) returned.push_back(item);
    latency_max = cycle - item.accept_cycle > latency_max ? cycle - item.accept_cycle : latency_max;
    latency_sum += real'(cycle - item.accept_cycle);

    foreach (item.expected[i]) begin
      reason = model.compare_hit(item.details[i], item.expected[i], seen);
      if (i == 0) first_reason = reason;
      if (reason == "") begin
        match = i;
        break;
      end
    end
    if (match < 0) begin
      string report;
      mismatches++;
      item.mismatch = first_reason;
      report = $sformatf(
          "hit warp %0d lane %0d mismatch: %s\n  request  %s\n  record   %p\n  desc     %h fetch_err %0d desc_err %0d regs %s\n  expected %s\n  seen     %s",
          seen.warp,
          seen.lane,
          first_reason,
          format_req(
              item.req
          ),
          item.record,
          item.desc[0],
          item.fetch_err,
          item.desc_err,
          format_regs(
              item.regs
          ),
          format_rsp(
              item.expected[0]
          ),
          format_rsp(
              seen
          )
      );
      if (!hold_mismatches) tb_error(report);
      else if (held_shown < held_shown_limit) begin
        held_shown++;
        $display("%0t: %s", $time, report);
      end
      match = 0;
    end
    if (item.in_range[match]) begin
      accuracy.set_regs(item.used_regs[match]);
      accuracy.record(item.req, item.expected[match], seen, item.lod_exact[match]);
    end
    if (item.group >= 0) begin
      group_w[item.group].push_back(item.w_hit_magnitude);
      group_lod[item.group].push_back(int'(seen.lod));
    end
    if (!hold_mismatches) item.details.delete();
  endfunction

  // Reset drops every hit in flight
  function automatic void flush();
    for (int warp = 0; warp < NumWarps; warp++) begin
      discarded += pending[warp].size();
      pending[warp].delete();
    end
    outstanding = 0;
    clear_kinds();
  endfunction

  // Hits in flight that any of their predictions gives the kind
  function automatic int unsigned in_flight_of_kind(int unsigned kind);
    int unsigned count = 0;
    bit possible;
    for (int warp = 0; warp < NumWarps; warp++) begin
      foreach (pending[warp][i]) begin
        possible = 0;
        foreach (pending[warp][i].expected[j])
        if (kind_of(pending[warp][i].expected[j].status) == kind) possible = 1;
        count += possible;
      end
    end
    return count;
  endfunction

  function automatic void clear_kinds();
    foreach (kind_count[i]) kind_count[i] = 0;
  endfunction

  function automatic void check_monotonic();
    int checked = 0;
    foreach (group_w[group]) begin
      for (int i = 0; i < group_w[group].size(); i++) begin
        for (int j = 0; j < group_w[group].size(); j++) begin
          if (group_w[group][j] > group_w[group][i] && group_lod[group][j] < group_lod[group][i])
            tb_error($sformatf(
                     "group %0d: lod %0d at |w_hit| %g falls to %0d at |w_hit| %g",
                     group,
                     group_lod[group][i],
                     group_w[group][i],
                     group_lod[group][j],
                     group_w[group][j]
                     ));
        end
      end
      checked++;
    end
    $display("monotonic: %0d groups checked", checked);
    if (checked == 0) tb_error("monotonic: no groups returned");
  endfunction

  function automatic void final_check();
    for (int warp = 0; warp < NumWarps; warp++)
    if (pending[warp].size() != 0)
      tb_error($sformatf("warp %0d: %0d hits never returned", warp, pending[warp].size()));
    $display("scoreboard: %0d accepted, %0d returned, %0d discarded at reset, %0d mismatches",
             accepted, responded, discarded, mismatches);
    $display("scoreboard: %0d secondary cones returned past their focus", past_focus);
    if (responded > 0)
      $display(
          "latency from accept: mean %.1f, worst %0d cycles", latency_sum / responded, latency_max
      );
    foreach (status_count[i])
    if (status_count[i] != 0) $display("  status %s: %0d", krl_status_e'(i), status_count[i]);
  endfunction
endclass
