// Top-level testbench classes
package krl_tb_pkg;
  import krl_pkg::*;

  localparam int unsigned RecordWords = 16;
  localparam int unsigned DescWords = 8;
  localparam int unsigned BeatWords = AxiDataW / 32;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned NumKinds = 9;
  localparam int unsigned RecordSize = 64;
  localparam int unsigned DescSize = 32;
  localparam logic [AxiRespW-1:0] RespOkay = 2'b00;
  localparam logic [AxiRespW-1:0] RespExokay = 2'b01;

  typedef logic [31:0] word_t;
  typedef logic [AxiDataW-1:0] beat_t;
  typedef word_t record_words_t[RecordWords];
  typedef word_t desc_words_t[DescWords];

  // Error accounting
  int unsigned error_count = 0;
  int unsigned error_limit = 20;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= error_limit) $display("ERROR @%0t: %s", $time, message);
    else if (error_count == error_limit + 1) $display("ERROR: further errors not printed");
  endfunction

  // FP32 helpers
  // We convert by hand because the simulator's $shortrealtobits does not round to binary32.
  function automatic fp32_t to_fp32(real value);
    logic [63:0] bits;
    logic sign;
    int exponent;
    logic [52:0] mantissa;
    logic [23:0] kept;
    logic [28:0] dropped;
    bits = $realtobits(value);
    sign = bits[63];
    if (bits[62:52] == 11'h7ff) return bits[51:0] != 0 ? 32'h7fc0_0000 : {sign, 8'hff, 23'h0};
    if (bits[62:52] == 0) return {sign, 31'h0};
    exponent = int'(bits[62:52]) - 1023;
    mantissa = {1'b1, bits[51:0]};
    kept = mantissa[52:29];
    dropped = mantissa[28:0];
    if (dropped > 29'h1000_0000 || (dropped == 29'h1000_0000 && kept[0])) begin
      kept = kept + 1;
      if (kept == 0) begin
        kept = 24'h80_0000;
        exponent++;
      end
    end
    if (exponent > 127) return {sign, 8'hff, 23'h0};
    if (exponent < -126) return {sign, 31'h0};
    return {sign, 8'(exponent + 127), kept[22:0]};
  endfunction

  function automatic real from_fp32(fp32_t bits);
    real value;
    if (bits[30:23] == 8'hff) begin
      if (bits[22:0] != 0) return $bitstoreal(64'h7ff8_0000_0000_0000);
      return $bitstoreal({bits[31], 63'h7ff0_0000_0000_0000});
    end
    if (bits[30:23] == 0) begin
      value = real'(bits[22:0]) * $bitstoreal(64'h36a0_0000_0000_0000);  // 2^-149
      return bits[31] ? -value : value;
    end
    return $bitstoreal({bits[31], 11'(bits[30:23] + 11'd896), bits[22:0], 29'h0});
  endfunction

  function automatic real magnitude(real value);
    return value < 0 ? -value : value;
  endfunction

  // Random draws
  function automatic real uniform(real low, real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  function automatic real log_uniform(real low_exp, real high_exp);
    return 2.0 ** uniform(low_exp, high_exp);
  endfunction

  function automatic bit coin();
    return $urandom_range(1) != 0;
  endfunction

  function automatic bit chance(real probability);
    return real'($urandom) / 4294967296.0 < probability;
  endfunction

  function automatic int unsigned kind_of(krl_status_e status);
    case (status)
      KrlStErrNan: return 0;
      KrlStErrInf: return 1;
      KrlStErrZeroDir: return 2;
      KrlStErrFetch: return 3;
      KrlStErrDesc: return 4;
      KrlStErrRecord: return 5;
      KrlStWorldDegen: return 6;
      KrlStUvDegen: return 7;
      default: return NumKinds;
    endcase
  endfunction

  // Readable dumps
  function automatic string format_req(krl_hit_req_t req);
    string text;
    text = $sformatf(
        "warp %0d lane %0d secondary %0d tex %h rec %h w %h gamma %h t %h dir %h %h %h",
        req.warp,
        req.lane,
        req.secondary,
        req.tex_id,
        req.rec_addr,
        req.w,
        req.gamma,
        req.t,
        req.dir[0],
        req.dir[1],
        req.dir[2]
    );
    for (int k = 0; k < 3; k++)
    text = {text, $sformatf(" p%0d %h %h %h", k, req.pos[k][0], req.pos[k][1], req.pos[k][2])};
    return text;
  endfunction

  function automatic string format_rsp(krl_hit_rsp_t rsp);
    return $sformatf(
        "warp %0d lane %0d status %h lod %h minor %h axis %h %h w_out %h gamma_out %h",
        rsp.warp,
        rsp.lane,
        rsp.status,
        {
          2'b00, rsp.lod
        },
        {
          2'b00, rsp.lod_minor
        },
        rsp.axis_u,
        rsp.axis_v,
        rsp.w_out,
        rsp.gamma_out
    );
  endfunction

  function automatic string format_regs(krl_lod_regs_t regs);
    return $sformatf(
        "bias %h min %h max %h nd_clamp %h",
        {
          2'b00, regs.lod_bias
        },
        {
          2'b00, regs.lod_min
        },
        {
          2'b00, regs.lod_max
        },
        {
          2'b00, regs.nd_clamp
        }
    );
  endfunction

  `include "krl_ref_model.sv"
  `include "krl_gate_model.sv"
  `include "krl_accuracy.sv"
  `include "krl_cases.sv"
  `include "krl_knobs.sv"
  `include "krl_memory.sv"
  `include "krl_axi_txn.sv"
  `include "krl_hit_item.sv"
  `include "krl_scene.sv"
  `include "krl_scoreboard.sv"

endpackage
