// One AXI read burst held by the memory model
class krl_axi_txn;
  int unsigned id;
  logic [AddrW-1:0] address;
  int unsigned beats;
  int unsigned next_beat = 0;
  longint unsigned due_cycle;
  longint unsigned ar_cycle;
  beat_t data[$];
  logic [AxiRespW-1:0] resp[$];
endclass
