// Shared definitions of the attribute fetch testbench
package krl_attr_fetch_tb_pkg;

  localparam int unsigned WordsPerRecord = 16;
  localparam int unsigned WordsPerBeat = 8;
  localparam int unsigned WordW = 32;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExokay = 2'b01;

  // Memory contents are a hash of the word address, so every record differs
  function automatic logic [WordW-1:0] mem_word(logic [63:0] addr, int unsigned word);
    logic [63:0] x;
    x = (addr + 64'(4 * word)) ^ 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    x = x ^ (x >> 31);
    return x[WordW-1:0];
  endfunction

  // Knobs of one test phase
  typedef struct {
    string name;
    int unsigned requests;
    int unsigned req_percent;
    int unsigned arready_percent;
    int unsigned ar_block_percent;
    int unsigned ar_block_cycles;
    int unsigned lat_min;
    int unsigned lat_max;
    int unsigned long_lat_percent;
    int unsigned r_idle_percent;
    int unsigned err_percent;
    int unsigned resets;
  } phase_cfg_t;

endpackage
