// AXI4 read slave model for record reads
//
// Each accepted read waits a random latency in its ID's queue. Every cycle one
// due burst is picked at random across IDs, so bursts of different IDs return
// out of order and their beats interleave, while one ID stays in order.
module krl_axi_record_slave
  import krl_pkg::*;
  import krl_attr_fetch_tb_pkg::*;
#(
    parameter int unsigned IdW = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input phase_cfg_t cfg_i,

    input  logic                arvalid_i,
    output logic                arready_o,
    input  logic [     IdW-1:0] arid_i,
    input  logic [   AddrW-1:0] araddr_i,
    output logic                rvalid_o,
    input  logic                rready_i,
    output logic [     IdW-1:0] rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [AxiRespW-1:0] rresp_o,
    output logic                rlast_o
);

  localparam int unsigned NumIds = 2 ** IdW;

  typedef struct {
    logic [AddrW-1:0] addr;
    longint unsigned  due;
    int unsigned      beat;
  } burst_t;

  burst_t          pending    [NumIds][$];
  longint unsigned now;
  int unsigned     block_left;

  function automatic logic [AxiRespW-1:0] random_resp(int unsigned err_percent);
    if ($urandom_range(99) < err_percent) begin
      return ($urandom_range(1) == 0) ? AxiRespSlverr : AxiRespDecerr;
    end
    return $urandom_range(3) == 0 ? RespExokay : RespOkay;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (pending[i]) pending[i].delete();
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= RespOkay;
      rlast_o   <= 1'b0;
      now        = 0;
      block_left = 0;
    end else begin
      now++;

      // Accept a read
      if (arvalid_i && arready_o) begin
        burst_t burst;
        int unsigned latency;
        latency = $urandom_range(99) < cfg_i.long_lat_percent ? $urandom_range(200, 50) :
            $urandom_range(cfg_i.lat_max, cfg_i.lat_min);
        burst.addr = araddr_i;
        burst.due = now + longint'(latency);
        burst.beat = 0;
        pending[arid_i].push_back(burst);
      end

      // Long ARREADY blocks fill the master's queue
      if (block_left > 0) begin
        block_left--;
        arready_o <= 1'b0;
      end else if ($urandom_range(999) < 10 * cfg_i.ar_block_percent) begin
        block_left = cfg_i.ar_block_cycles;
        arready_o <= 1'b0;
      end else begin
        arready_o <= $urandom_range(99) < cfg_i.arready_percent;
      end

      // Retire an accepted beat
      if (rvalid_o && rready_i) begin
        pending[rid_o][0].beat++;
        if (rlast_o) void'(pending[rid_o].pop_front());
      end

      // Hold a beat until it is taken, else pick a due burst
      if (!(rvalid_o && !rready_i)) begin
        int candidates[$];
        candidates.delete();
        for (int id = 0; id < NumIds; id++) begin
          if (pending[id].size() != 0 && pending[id][0].due <= now) candidates.push_back(id);
        end
        if (candidates.size() != 0 && $urandom_range(99) >= cfg_i.r_idle_percent) begin
          int id;
          burst_t burst;
          logic [AxiDataW-1:0] data;
          id = candidates[$urandom_range(candidates.size()-1)];
          burst = pending[id][0];
          for (int j = 0; j < WordsPerBeat; j++) begin
            data[j*WordW+:WordW] = mem_word(64'(burst.addr), burst.beat * WordsPerBeat + j);
          end
          rvalid_o <= 1'b1;
          rid_o    <= IdW'(id);
          rdata_o  <= data;
          rresp_o  <= random_resp(cfg_i.err_percent);
          rlast_o  <= burst.beat == RecordBeats - 1;
        end else begin
          rvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
