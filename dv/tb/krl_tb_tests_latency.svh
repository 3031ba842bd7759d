// Latency tests with short attribute reads

// One hit at a time on a cached texture, each read answered at a fixed latency. A record is a
// two-beat burst and its first beat can only be taken in the cycle after the AR handshake, so
// two cycles from AR to RLAST is the shortest read there is.
task automatic test_latency_short();
  int unsigned latencies[12] = '{2, 3, 4, 5, 6, 7, 8, 16, 24, 28, 32, 64};
  localparam int unsigned Repeats = 4;
  logic [TexIdW-1:0] tex_id = scene.ColdTexBase + 16'h6000;
  string over = "", figures = "";
  int unsigned warp = 0;
  knobs.hits = 0;
  latency_record = 1;
  start();

  // Descriptor filled first
  send_queue.push_back(texture_hit(tex_id, 0));
  drain();
  scoreboard.keep_returned = 1;

  foreach (latencies[i]) begin
    longint unsigned worst = 0;
    attr_mem.fixed_latency = latencies[i];
    for (int repeat_index = 0; repeat_index < Repeats; repeat_index++) begin
      krl_hit_item  item = texture_hit(tex_id, 0);
      hit_latency_t result;
      item.req.warp = WarpW'(warp);
      warp = (warp + 1) % 32;
      send_queue.push_back(item);
      drain();
      if (!bound_hit("latency_short", item, result)) continue;
      if (result.ar_to_rlast != 64'(latencies[i]))
        tb_error($sformatf(
                 "latency_short: read answered in %0d cycles, expected %0d",
                 result.ar_to_rlast,
                 latencies[i]
                 ));
      if (result.extra > worst) worst = result.extra;
      $display("latency_short: AR to RLAST %0d, read latency %0d, response %0d after accept,",
               result.ar_to_rlast, result.read_latency, item.response_cycle - item.accept_cycle);
      $display("  %0d beyond the read, %0d after RLAST", result.extra,
               item.response_cycle - attr_reads[item.req.rec_addr].rlast_cycle);
    end
    figures = {figures, $sformatf(" L%0d %0d", latencies[i], worst)};
    if (worst > 40) over = {over, $sformatf(" L%0d %0d", latencies[i], worst)};
    scoreboard.returned.delete();
  end
  attr_mem.fixed_latency = 0;
  $display("FIGURES latency_short: worst cycles beyond the read at each read latency:%s", figures);
  if (over != "") tb_error($sformatf("latency_short: over 40 cycles beyond the read at%s", over));
endtask
