// Tag allocation order seen through ARID inside krl_tb

// Tags are picked round-robin over their low bits, which are the attribute ARID. While no ID can
// have all its tags in use, the hit accepted after another therefore reads with the next ARID. A
// hit that sends no read, or a reset between the two, leaves that pair unchecked.
localparam int unsigned TagsPerId = Cfg.num_tags / Cfg.num_attr_ids;

typedef struct {
  logic [AddrW-1:0] address;
  int unsigned epoch;
  int unsigned peak_before;
  bit has_read;
  int unsigned arid;
} tag_order_hit_t;

bit tag_order_record = 0;
tag_order_hit_t tag_order_hits[$];
int unsigned tag_order_first_open = 0;
int unsigned tag_order_epoch = 0;
int unsigned tag_order_unanswered = 0;
int unsigned tag_order_peak = 0;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    tag_order_epoch++;
    tag_order_unanswered = 0;
    tag_order_peak = 0;
  end else if (tag_order_record) begin
    if (hit_rsp_valid && hit_rsp_ready && tag_order_unanswered != 0) tag_order_unanswered--;

    if (hit_req_valid && hit_req_ready) begin
      tag_order_hit_t hit;
      hit.address = hit_req.rec_addr;
      hit.epoch = tag_order_epoch;
      hit.peak_before = tag_order_peak;
      hit.has_read = 0;
      hit.arid = 0;
      tag_order_hits.push_back(hit);
      tag_order_unanswered++;
      tag_order_peak = tag_order_unanswered;
    end

    // Reads leave in acceptance order, so the oldest hit without a read and with this address
    // owns the AR.
    if (attr_arvalid && attr_arready) begin
      bit found;
      found = 0;
      for (int i = int'(tag_order_first_open); i < tag_order_hits.size(); i++)
      if (!tag_order_hits[i].has_read && tag_order_hits[i].address[AddrW-1:6] == attr_araddr[AddrW-1:6])
      begin
        tag_order_hits[i].has_read = 1;
        tag_order_hits[i].arid = 32'(attr_arid);
        found = 1;
        break;
      end
      if (!found) tb_error($sformatf("tag order: AR to %h matches no accepted hit", attr_araddr));
      while (tag_order_first_open < tag_order_hits.size() &&
             tag_order_hits[tag_order_first_open].has_read)
      tag_order_first_open++;
    end

    if (tag_order_unanswered > tag_order_peak) tag_order_peak = tag_order_unanswered;
  end
end

// Every checkable pair, with a message for the first few that break the order
task automatic check_tag_order(string test, int unsigned minimum);
  int unsigned checked = 0, wrong = 0;
  for (int i = 1; i < tag_order_hits.size(); i++) begin
    tag_order_hit_t previous = tag_order_hits[i-1];
    tag_order_hit_t hit = tag_order_hits[i];
    int unsigned expected = (previous.arid + 1) % Cfg.num_attr_ids;
    if (!previous.has_read || !hit.has_read || previous.epoch != hit.epoch) continue;
    if (hit.peak_before > TagsPerId) continue;
    checked++;
    if (hit.arid != expected) begin
      wrong++;
      if (wrong <= 5)
        $display(
            "%s: hit %0d read with ARID %0d after ARID %0d, expected %0d",
            test,
            i,
            hit.arid,
            previous.arid,
            expected
        );
    end
  end
  $display("%s: tag order checked on %0d of %0d consecutive hits, %0d out of order", test, checked,
           tag_order_hits.size() == 0 ? 0 : tag_order_hits.size() - 1, wrong);
  if (wrong != 0) tb_error($sformatf("%s: %0d hits out of round-robin ARID order", test, wrong));
  if (checked < minimum)
    tb_error($sformatf("%s: tag order checked on only %0d pairs", test, checked));
endtask
