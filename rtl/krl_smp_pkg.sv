// Texture sampler shared types, formats and constants
package krl_smp_pkg;

  import krl_pkg::*;

  // Configuration
  typedef struct packed {
    int unsigned num_slots;
    int unsigned num_lines;
    int unsigned num_ways;
    int unsigned quad_depth;
    int unsigned num_read_ids;
    int unsigned max_reads;
    int unsigned rsp_depth;
    int unsigned addr_w;
  } krl_smp_cfg_t;

  localparam krl_smp_cfg_t KrlSmpCfgFull = '{
      num_slots: 16,
      num_lines: 128,
      num_ways: 32,
      quad_depth: 256,
      num_read_ids: 16,
      max_reads: 64,
      rsp_depth: 16,
      addr_w: 48
  };

  localparam krl_smp_cfg_t KrlSmpCfgDefault = KrlSmpCfgFull;

  // Request and response fields
  localparam int unsigned SmpIdW = 8;
  localparam int unsigned SlotW = 4;
  localparam int unsigned SmpLodW = 14;  // s5.8, as Krump-LOD's lod
  localparam int unsigned SmpAxisW = 16;  // s1.14, as Krump-LOD's axis
  localparam int unsigned NumChannels = 4;
  localparam int unsigned UnormW = 8;
  localparam int unsigned LinearW = 2 * UnormW + 1;  // sRGB entries up to 65536

  // Slot fields
  localparam int unsigned SmpAddrMaxW = 48;
  localparam int unsigned LineBytesW = 6;
  localparam int unsigned LineAddrW = SmpAddrMaxW - LineBytesW;
  localparam int unsigned LogSizeW = 4;
  localparam int unsigned LogSizeMax = 12;
  localparam int unsigned MipLevelW = 4;
  localparam int unsigned LevelsMax = 13;
  localparam int unsigned AnisoW = 3;
  localparam int unsigned AnisoLog2Max = 4;

  // Probes, positions and weights
  localparam int unsigned ProbesMax = 16;
  localparam int unsigned ProbeW = 5;  // c = 2k - (N - 1), -15 to 15
  localparam int unsigned SubW = 8;  // sub-texel bits
  localparam int unsigned WeightW = SubW + 1;  // 0 to 256
  localparam int unsigned CenterFracW = 20;
  localparam int unsigned CenterW = CenterFracW + 3;  // signed, [-1, 2]
  localparam int unsigned ExpTableFracW = 16;
  localparam int unsigned ExpTableW = ExpTableFracW + 1;
  localparam int unsigned ExpTableIdxW = 8;
  localparam int unsigned StepMantW = SmpAxisW + ExpTableW - 1;  // |axis| * T, 32 bits
  localparam int unsigned StepExpW = 8;  // signed

  // Step exponent E of a quad, and E + wl at a level 2^wl texels wide
  localparam int StepExpMin = -63;
  localparam int StepExpMax = 17;
  localparam int StepPlaceMax = StepExpMax + LogSizeMax / 2;  // 23
  localparam int StepShiftMax = StepPlaceMax - StepExpMin;  // 86

  // Tags, lines and data banks
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankW = 2;
  localparam int unsigned QuadTexels = 4;
  localparam int unsigned LineW = 7;  // line slot, {tag bank, set, way}
  localparam int unsigned EntryW = 4;  // texel's entry in its data bank row
  localparam int unsigned BankRowW = 128;  // one line's texels of one parity class
  localparam int unsigned BankHalfW = BankRowW / 2;
  localparam int unsigned TexelW = 32;

  // AXI read of one line, two 32-byte beats
  localparam int unsigned LineBeats = 2;
  localparam logic [AxiLenW-1:0] LineArLen = AxiLenW'(LineBeats - 1);
  localparam logic [AxiSizeW-1:0] LineArSize = AxiSizeW'($clog2(AxiDataW / 8));

  localparam int unsigned SmpCountW = 32;

  typedef enum logic [1:0] {
    KrlSmpR8     = 2'd0,
    KrlSmpRg8    = 2'd1,
    KrlSmpRgba8  = 2'd2,
    KrlSmpSrgba8 = 2'd3
  } krl_smp_format_e;

  typedef enum logic [1:0] {
    KrlSmpRepeat = 2'd0,
    KrlSmpMirror = 2'd1,
    KrlSmpEdge   = 2'd2,
    KrlSmpBorder = 2'd3
  } krl_smp_wrap_e;

  // log2 of the texel size in bytes, which keys a cached line with its address
  typedef enum logic [1:0] {
    KrlSmpTexel1 = 2'd0,
    KrlSmpTexel2 = 2'd1,
    KrlSmpTexel4 = 2'd2
  } krl_smp_texel_e;

  typedef enum logic [1:0] {
    KrlSmpStOk    = 2'd0,
    KrlSmpStCoord = 2'd1,
    KrlSmpStSlot  = 2'd2,
    KrlSmpStFetch = 2'd3
  } krl_smp_status_e;

  // Texture slot, as the register block holds it
  typedef struct packed {
    logic                 enable;
    logic [LineAddrW-1:0] base_line;
    logic [LogSizeW-1:0]  log2_width;
    logic [LogSizeW-1:0]  log2_height;
    logic [MipLevelW-1:0] levels;
    krl_smp_format_e      format;
    krl_smp_wrap_e        wrap_u;
    krl_smp_wrap_e        wrap_v;
    logic [AnisoW-1:0]    aniso_log2;
    logic                 mip_linear;
  } krl_smp_slot_t;

  // Sample request and response
  typedef struct packed {
    logic [SmpIdW-1:0]          id;
    logic [SlotW-1:0]           slot;
    fp32_t                      u;
    fp32_t                      v;
    logic signed [SmpLodW-1:0]  lod;
    logic signed [SmpLodW-1:0]  lod_minor;
    logic signed [SmpAxisW-1:0] axis_u;
    logic signed [SmpAxisW-1:0] axis_v;
  } krl_smp_req_t;

  typedef struct packed {
    logic [SmpIdW-1:0]       id;
    krl_smp_status_e         status;
    fp32_t [NumChannels-1:0] color;   // [0] R to [3] A
  } krl_smp_rsp_t;

  // Fields every quad carries to the filter
  typedef struct packed {
    logic [SmpIdW-1:0]  id;
    logic               first;
    logic               last;
    krl_smp_status_e    status;
    logic [WeightW-1:0] level_weight;
    logic [AnisoW-1:0]  probes_log2;
    krl_smp_format_e    format;
  } krl_smp_quad_tag_t;

  // One step of a probe's position along one axis, in 2^-16 texels of level 0 before the
  // level's shift: sign * mant * 2^(exp + log2 of the level's size)
  typedef struct packed {
    logic                       neg;
    logic [StepMantW-1:0]       mant;
    logic signed [StepExpW-1:0] exp;
  } krl_smp_step_t;

  // Probe generator to address unit
  typedef struct packed {
    krl_smp_quad_tag_t         tag;
    logic [MipLevelW-1:0]      level;
    logic [LineAddrW-1:0]      base_line;
    logic [LogSizeW-1:0]       log2_width;
    logic [LogSizeW-1:0]       log2_height;
    krl_smp_wrap_e             wrap_u;
    krl_smp_wrap_e             wrap_v;
    logic signed [CenterW-1:0] center_u;
    logic signed [CenterW-1:0] center_v;
    logic signed [ProbeW-1:0]  probe;
    krl_smp_step_t             step_u;
    krl_smp_step_t             step_v;
  } krl_smp_probe_quad_t;

  // Texels of a quad in the order (x0, y0), (x0 + 1, y0), (x0, y0 + 1), (x0 + 1, y0 + 1)
  typedef struct packed {
    logic [QuadTexels-1:0]             border;
    logic [QuadTexels-1:0][BankW-1:0]  tag_bank;
    logic [QuadTexels-1:0][BankW-1:0]  data_bank;
    logic [QuadTexels-1:0][EntryW-1:0] entry;
    logic [SubW-1:0]                   frac_u;
    logic [SubW-1:0]                   frac_v;
  } krl_smp_texel_map_t;

  // Address unit to tags: the quad's lines by tag bank (tile parity)
  typedef struct packed {
    krl_smp_quad_tag_t                  tag;
    krl_smp_texel_map_t                 texels;
    krl_smp_texel_e                     texel_size;
    logic [NumBanks-1:0]                line_valid;
    logic [NumBanks-1:0][LineAddrW-1:0] line_addr;
  } krl_smp_addr_quad_t;

  // Tags to quad FIFO: the line slot that the quad references in each tag bank
  typedef struct packed {
    krl_smp_quad_tag_t              tag;
    krl_smp_texel_map_t             texels;
    logic [NumBanks-1:0]            line_valid;
    logic [NumBanks-1:0][LineW-1:0] line;
  } krl_smp_quad_entry_t;

  // Data unit to filter
  typedef struct packed {
    krl_smp_quad_tag_t                 tag;
    logic [QuadTexels-1:0]             border;
    logic [SubW-1:0]                   frac_u;
    logic [SubW-1:0]                   frac_v;
    logic [QuadTexels-1:0][TexelW-1:0] texel;
  } krl_smp_texels_t;

  // Tags to fill unit: one line to read
  typedef struct packed {
    logic [LineW-1:0]     line;
    logic [LineAddrW-1:0] addr;
    krl_smp_texel_e       texel_size;
  } krl_smp_fill_req_t;

  // Counter events
  typedef struct packed {
    logic sample;
    logic           quad;
    logic [BankW:0] lookups;
    logic [BankW:0] misses;
  } krl_smp_events_t;

  // Format helpers
  function automatic krl_smp_texel_e smp_texel_size(krl_smp_format_e format);
    case (format)
      KrlSmpR8:  return KrlSmpTexel1;
      KrlSmpRg8: return KrlSmpTexel2;
      default:   return KrlSmpTexel4;
    endcase
  endfunction

  // Tile of 64 bytes: 8x8, 8x4 or 4x4 texels
  function automatic logic [1:0] smp_tile_log2_width(krl_smp_texel_e size);
    return size == KrlSmpTexel4 ? 2'd2 : 2'd3;
  endfunction

  function automatic logic [1:0] smp_tile_log2_height(krl_smp_texel_e size);
    return size == KrlSmpTexel1 ? 2'd3 : 2'd2;
  endfunction

  // Sizes from the configuration
  function automatic int unsigned smp_sets(krl_smp_cfg_t cfg);
    return cfg.num_lines / (NumBanks * cfg.num_ways);
  endfunction

  function automatic int unsigned smp_set_w(krl_smp_cfg_t cfg);
    return smp_sets(cfg) > 1 ? $clog2(smp_sets(cfg)) : 1;
  endfunction

  function automatic int unsigned smp_way_w(krl_smp_cfg_t cfg);
    return cfg.num_ways > 1 ? $clog2(cfg.num_ways) : 1;
  endfunction

  function automatic int unsigned smp_read_id_w(krl_smp_cfg_t cfg);
    return cfg.num_read_ids > 1 ? $clog2(cfg.num_read_ids) : 1;
  endfunction

  function automatic int unsigned smp_slot_idx_w(krl_smp_cfg_t cfg);
    return cfg.num_slots > 1 ? $clog2(cfg.num_slots) : 1;
  endfunction

  // A reference is held per quad and line: one per quad in the FIFO, one for the quad at the
  // tags and one for the quad whose release is on its way back
  function automatic int unsigned smp_ref_w(krl_smp_cfg_t cfg);
    return $clog2(cfg.quad_depth + 3);
  endfunction

endpackage
