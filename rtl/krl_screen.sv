// FP32 screening of the position-phase operands of a hit
//
// Denormals are flushed to a zero of the same sign. The status reports the
// first of NaN, infinity and an all-zero direction, in that order of priority.
module krl_screen
  import krl_pkg::*;
(
    input  krl_pos_in_t raw_i,
    output krl_pos_in_t flushed_o,
    output krl_status_e status_o
);

  localparam int unsigned NumVec = 3;
  localparam int unsigned NumScalar = 3;
  localparam int unsigned NumFields = NumScalar + NumVec + NumVec * NumVec;

  fp32_t [NumFields-1:0] raw_fields;
  fp32_t [NumFields-1:0] flushed_fields;
  logic  [NumFields-1:0] field_nan;
  logic  [NumFields-1:0] field_inf;
  logic  [   NumVec-1:0] dir_zero;

  typedef struct packed {
    logic                 sign;
    logic [Fp32ExpW-1:0]  exponent;
    logic [Fp32FracW-1:0] mantissa;
  } fp32_fields_t;

  fp32_fields_t [NumFields-1:0] fields;

  // Field list
  always_comb begin
    raw_fields[0] = raw_i.w;
    raw_fields[1] = raw_i.gamma;
    raw_fields[2] = raw_i.t;
    for (int unsigned k = 0; k < NumVec; k++) begin
      raw_fields[NumScalar+k] = raw_i.dir[k];
      for (int unsigned v = 0; v < NumVec; v++) begin
        raw_fields[NumScalar+NumVec+NumVec*v+k] = raw_i.pos[v][k];
      end
    end
  end

  // Classify and flush
  assign fields = raw_fields;

  always_comb begin
    for (int unsigned f = 0; f < NumFields; f++) begin
      field_nan[f] = (&fields[f].exponent) && (|fields[f].mantissa);
      field_inf[f] = (&fields[f].exponent) && !(|fields[f].mantissa);
      if (fields[f].exponent == '0) begin
        flushed_fields[f] = {fields[f].sign, {(Fp32W - 1) {1'b0}}};
      end else begin
        flushed_fields[f] = raw_fields[f];
      end
    end
  end

  always_comb begin
    flushed_o.w     = flushed_fields[0];
    flushed_o.gamma = flushed_fields[1];
    flushed_o.t     = flushed_fields[2];
    for (int unsigned k = 0; k < NumVec; k++) begin
      flushed_o.dir[k] = flushed_fields[NumScalar+k];
      for (int unsigned v = 0; v < NumVec; v++) begin
        flushed_o.pos[v][k] = flushed_fields[NumScalar+NumVec+NumVec*v+k];
      end
    end
  end

  // Status
  always_comb begin
    for (int unsigned k = 0; k < NumVec; k++) begin
      dir_zero[k] = fields[NumScalar+k].exponent == '0;
    end
    if (|field_nan) begin
      status_o = KrlStErrNan;
    end else if (|field_inf) begin
      status_o = KrlStErrInf;
    end else if (&dir_zero) begin
      status_o = KrlStErrZeroDir;
    end else begin
      status_o = KrlStOk;
    end
  end

endmodule
