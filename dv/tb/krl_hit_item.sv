// One hit as sent and as predicted
class krl_hit_item;
  krl_hit_req_t req;
  record_words_t record;
  desc_words_t desc;
  bit fetch_err;
  bit desc_err;
  krl_lod_regs_t regs;

  // A hit may see any of several register or descriptor values.
  krl_hit_rsp_t expected[$];
  real lod_exact[$];
  bit in_range[$];
  krl_lod_regs_t used_regs[$];
  krl_ref_model::detail_t details[$];

  longint unsigned accept_cycle;
  longint unsigned response_cycle;
  krl_hit_rsp_t seen;
  bit returned = 0;
  string mismatch = "";
  int unsigned idle_before = 0;
  int group = -1;
  real w_hit_magnitude;

  function automatic void predict(krl_ref_model model, krl_lod_regs_t with_regs,
                                  desc_words_t with_desc, bit with_desc_err);
    expected.push_back(model.predict(req, record, with_desc, fetch_err, with_desc_err, with_regs));
    lod_exact.push_back(model.last_lod_exact);
    in_range.push_back(model.last_lod_valid && model.last_in_range);
    used_regs.push_back(with_regs);
    details.push_back(model.last_detail);
  endfunction
endclass
