// Test knobs from plusargs
class krl_knobs;
  typedef enum int {
    SceneTriangles,
    ScenePlane,
    SceneMirror,
    SceneMixed
  } scene_e;

  string test_name = "smoke";
  int unsigned seed = 1;
  int unsigned hits = 200;
  scene_e scene = SceneTriangles;

  // Traversal
  real req_gap = 0.0;  // chance of an idle cycle before a request
  bit warp_burst = 0;  // 32 lanes of one warp back to back
  bit burst_in_turn = 0;  // bursts of warps 0 to 31 in turn, not drawn at random
  int unsigned num_active_warps = 32;
  int unsigned num_hot_textures = 8;
  real desc_hit_target = 0.9;
  bit many_textures = 0;

  // Memory
  int unsigned lat_min = 50;
  int unsigned lat_max = 200;
  bit mem_stall = 0;
  real r_gap = 0.0;
  real arready_low = 0.0;
  bit interleave = 1;

  // Texture unit
  real rsp_stall = 0.0;
  real long_stall = 0.0;
  int unsigned long_stall_max = 2000;

  // Injected errors
  real fetch_err = 0.0;
  real desc_err = 0.0;

  int unsigned watchdog = 20000;

  // Readies toward the block held high in reset and in the first cycle after it
  bit ready_in_reset = 0;

  function automatic real percent(string name, real fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return real'(value) / 100.0;
    return fallback;
  endfunction

  function automatic int unsigned number(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic void read_plusargs();
    string scene_name;
    void'($value$plusargs("test=%s", test_name));
    seed = number("seed", seed);
    hits = number("hits", hits);
    if ($value$plusargs("scene=%s", scene_name)) begin
      case (scene_name)
        "triangles": scene = SceneTriangles;
        "plane": scene = ScenePlane;
        "mirror": scene = SceneMirror;
        "mixed": scene = SceneMixed;
        default: tb_error($sformatf("unknown scene %s", scene_name));
      endcase
    end
    req_gap = percent("req_gap", req_gap);
    warp_burst = number("warp_burst", 32'(warp_burst)) != 0;
    burst_in_turn = number("burst_in_turn", 32'(burst_in_turn)) != 0;
    many_textures = number("many_textures", 32'(many_textures)) != 0;
    lat_min = number("lat_min", lat_min);
    lat_max = number("lat_max", lat_max);
    mem_stall = number("mem_stall", 32'(mem_stall)) != 0;
    r_gap = percent("r_gap", r_gap);
    arready_low = percent("arready_low", arready_low);
    interleave = number("interleave", 32'(interleave)) != 0;
    rsp_stall = percent("rsp_stall", rsp_stall);
    long_stall = real'(number("long_stall_permille", int'(long_stall * 1000.0))) / 1000.0;
    long_stall_max = number("long_stall_max", long_stall_max);
    fetch_err = percent("fetch_err", fetch_err);
    desc_err = percent("desc_err", desc_err);
    watchdog = number("watchdog", watchdog);
  endfunction

  function automatic string describe();
    return $sformatf(
        "test=%s seed=%0d hits=%0d scene=%s latency=%0d..%0d mem_stall=%0d rsp_stall=%.2f",
        test_name,
        seed,
        hits,
        scene.name(),
        lat_min,
        lat_max,
        mem_stall,
        rsp_stall
    );
  endfunction
endclass
