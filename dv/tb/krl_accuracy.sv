// λ accuracy statistics against the float64 model
class krl_accuracy;

  localparam real FineBound = 1.0 / 64.0;
  localparam real HardBound = 1.0 / 16.0;

  int unsigned checked;
  int unsigned fine;
  int unsigned skipped;
  real worst_error;
  string worst_hit;
  string misses[$];

  // The clamp of the exact λ uses these, so set them when a run changes the registers.
  krl_lod_regs_t regs;

  function new();
    regs = '{
        lod_bias: LodBiasReset,
        lod_min: LodMinReset,
        lod_max: LodMaxReset,
        nd_clamp: NdClampReset
    };
    checked = 0;
    fine = 0;
    skipped = 0;
    worst_error = 0.0;
    worst_hit = "";
  endfunction

  function void set_regs(krl_lod_regs_t value);
    regs = value;
  endfunction

  static function real code_to_real(krl_lod_t code);
    return real'($signed(code)) / 256.0;
  endfunction

  // Saturation to s5.8 and then the register clamp, as the hardware applies them
  function real target(real lod_exact);
    real low, high;
    low  = code_to_real(regs.lod_min);
    high = code_to_real(regs.lod_max);
    if (lod_exact < -32.0) lod_exact = -32.0;
    if (lod_exact > 8191.0 / 256.0) lod_exact = 8191.0 / 256.0;
    if (lod_exact < low) lod_exact = low;
    if (lod_exact > high) lod_exact = high;
    return lod_exact;
  endfunction

  function void record(krl_hit_req_t req, krl_hit_rsp_t expected, krl_hit_rsp_t seen,
                       real lod_exact);
    real seen_lod, goal, error;
    string hit;

    // Only hits the formula applies to count
    if (expected.status != KrlStOk) begin
      skipped++;
      return;
    end

    seen_lod = code_to_real(seen.lod);
    goal = target(lod_exact);
    error = seen_lod - goal;
    if (error < 0.0) error = -error;

    // A NaN from the model fails every comparison, so it is made a miss here.
    if (lod_exact != lod_exact) error = 1.0e9;

    checked++;
    hit = $sformatf(
        "hit %0d warp %0d lane %0d: lod %.6f, exact %.6f, clamped %.6f, error %.6f, status 0x%h, request %h",
        checked,
        req.warp,
        req.lane,
        seen_lod,
        lod_exact,
        goal,
        error,
        seen.status,
        req
    );
    if (error <= FineBound) fine++;
    else misses.push_back(hit);
    if (error > worst_error || checked == 1) begin
      worst_error = error;
      worst_hit   = hit;
    end
  endfunction

  function bit report();
    bit  pass;
    real fraction;
    fraction = checked == 0 ? 0.0 : real'(fine) / real'(checked);
    pass = checked > 0 && 64'(fine) * 10000 >= 64'(checked) * 9999 && worst_error <= HardBound;

    $display("lod accuracy: %0d hits checked, %0d not ok and not counted", checked, skipped);
    $display("lod accuracy: %.4f%% within 1/64, %0d outside", 100.0 * fraction, misses.size());
    if (checked > 0) $display("lod accuracy: worst error %.6f at %s", worst_error, worst_hit);
    foreach (misses[i]) $display("lod miss: %s", misses[i]);
    if (checked == 0) $display("lod accuracy: FAIL, no hits were checked");
    else $display("lod accuracy: %s", pass ? "PASS" : "FAIL");
    return pass;
  endfunction

endclass
