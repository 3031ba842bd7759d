// Directed stimulus for cover points that the other tests leave open

localparam int unsigned CoverNumFields = 15;

// Generic directed hit with one field replaced
function automatic krl_hit_item field_hit(int unsigned field, logic [31:0] value);
  string case_name;
  krl_hit_req_t req;
  logic [31:0] record[16];
  logic [31:0] desc[8];
  krl_cases::fill(0, case_name, req, record, desc);
  krl_cases::set_field(req, field, value);
  return scene.directed(req, record, desc);
endfunction

// Infinity of both signs and zero of both signs on every hit field
task automatic queue_field_classes();
  logic [31:0] values[4] = '{32'h7f80_0000, 32'hff80_0000, 32'h0000_0000, 32'h8000_0000};
  for (int unsigned field = 0; field < CoverNumFields; field++)
    foreach (values[k]) begin
      send_queue.push_back(field_hit(field, values[k]));
      if (k % 2 == 1) send_queue.push_back(scene.next_hit());
    end
endtask

// Octahedral codes of -32768, and extents whose product W·H = 2^25 - 1 rounds up to 2^25
task automatic queue_code_edges();
  string case_name;
  krl_hit_req_t req;
  logic [31:0] record[16];
  logic [31:0] desc[8];
  krl_cases::fill(0, case_name, req, record, desc);
  krl_cases::set_normals(record, 32'h0000_8000, 32'h8000_0000, 32'h8000_8000);
  send_queue.push_back(scene.directed(req, record, desc));
  krl_cases::fill(0, case_name, req, record, desc);
  desc[0] = {16'd1800, 16'd18630};
  send_queue.push_back(scene.directed(req, record, desc));
endtask

// Every FP32 class on every query field, against a group with known contents
task automatic query_field_classes();
  gate_row_t row;
  fp32_t values[5] = '{Fp32QuietNan, Fp32PosInf, Fp32NegInf, 32'h0000_0003, 32'h8000_0000};
  for (int i = 0; i < 16; i++) row[i] = to_fp32(pow2(real'(i - 4)));
  program_group(40, row, Fp32One, 16);
  foreach (values[k]) begin
    send_query(fixed_query(40, values[k], to_fp32(0.25), Fp32One), 1);
    send_query(fixed_query(40, to_fp32(2.0), values[k], Fp32One), 1);
    send_query(fixed_query(40, to_fp32(2.0), to_fp32(0.25), values[k]), 1);
  end
  wait_queries();
endtask

// Descriptor base rewritten with its own value while misses wait for room in the fill queue.
// ARREADY is held low most of the time, so a waiting lookup allocates at a random cycle. The
// writes start once every hit is accepted, because a write waits for the presented hit.
task automatic base_writes_at_full_fill_queue();
  knobs.mem_stall   = 1;
  knobs.arready_low = 0.97;
  for (int round = 0; round < 8; round++) begin
    for (int i = 0; i < 6; i++)
    send_queue.push_back(texture_hit(scene.ColdTexBase + TexIdW'(32'h5000 + 8 * round + i), 0));
    while (send_queue.size() != 0 || presented != null) @(posedge clk);
    repeat (60) begin
      wait_cycles($urandom_range(2));
      apb_write(RegDescBaseLo, regs_value_lo());
    end
    drain();
  end
  knobs.mem_stall   = 0;
  knobs.arready_low = 0.0;
endtask

// More distinct missing textures in flight than entries, on slow fills, with base writes
// between the accepts
task automatic misses_beyond_entries();
  knobs.lat_min = 300;
  knobs.lat_max = 300;
  for (int i = 0; i < Cfg.num_tags; i++)
    send_queue.push_back(texture_hit(scene.ColdTexBase + TexIdW'(32'h6000 + i), 0));
  wait_cycles(100);
  repeat (120) begin
    wait_cycles($urandom_range(9, 3));
    apb_write(RegDescBaseLo, regs_value_lo());
  end
  drain();
endtask

// Every tag with its attribute read in flight, on reads slower than the tags take to fill
task automatic reads_on_every_tag();
  knobs.lat_min   = 400;
  knobs.lat_max   = 400;
  knobs.rsp_stall = 0.0;
  queue_hits(Cfg.num_tags + 16);
  drain();
endtask

task automatic test_cover();
  knobs.hits = 400;
  knobs.rsp_stall = 0.2;
  start();
  queue_hits(knobs.hits / 2);
  queue_field_classes();
  queue_code_edges();
  queue_hits(knobs.hits / 2);
  if (Cfg.en_gate) query_field_classes();
  drain();
  base_writes_at_full_fill_queue();
  misses_beyond_entries();
  reads_on_every_tag();
  knobs.lat_min = 50;
  knobs.lat_max = 200;
  check_counters();
endtask
