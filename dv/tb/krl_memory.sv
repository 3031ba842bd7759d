// Sparse memory behind both read ports
class krl_memory;
  // Storage is kept per 32-byte beat and read or written by the byte or word.
  beat_t beats[longint unsigned];
  logic [AxiRespW-1:0] responses[longint unsigned];
  int unsigned unwritten_reads = 0;

  function automatic longint unsigned beat_index(logic [AddrW-1:0] address);
    return longint'(address) >> $clog2(BeatBytes);
  endfunction

  function automatic beat_t filler(longint unsigned index);
    beat_t value;
    for (int i = 0; i < BeatWords; i++) value[32*i+:32] = 32'hbad0_0000 ^ 32'(index * 8 + i);
    return value;
  endfunction

  function automatic void write_byte(logic [AddrW-1:0] address, logic [7:0] data);
    longint unsigned index = beat_index(address);
    int unsigned offset = 32'(address[$clog2(BeatBytes)-1:0]);
    beat_t value = beats.exists(index) ? beats[index] : filler(index);
    value[8*offset+:8] = data;
    beats[index] = value;
  endfunction

  function automatic logic [7:0] read_byte(logic [AddrW-1:0] address);
    longint unsigned index = beat_index(address);
    int unsigned offset = 32'(address[$clog2(BeatBytes)-1:0]);
    return beats.exists(index) ? beats[index][8*offset+:8] : filler(index) [8*offset+:8];
  endfunction

  function automatic void write_word(logic [AddrW-1:0] address, word_t data);
    for (int i = 0; i < 4; i++) write_byte(address + AddrW'(i), data[8*i+:8]);
  endfunction

  function automatic word_t read_word(logic [AddrW-1:0] address);
    word_t data;
    for (int i = 0; i < 4; i++) data[8*i+:8] = read_byte(address + AddrW'(i));
    return data;
  endfunction

  function automatic bit written(logic [AddrW-1:0] address);
    return beats.exists(beat_index(address));
  endfunction

  // Whole beats for the AXI ports
  function automatic beat_t read_beat(logic [AddrW-1:0] address);
    longint unsigned index = beat_index(address);
    if (!beats.exists(index)) begin
      unwritten_reads++;
      return filler(index);
    end
    return beats[index];
  endfunction

  function automatic void set_response(logic [AddrW-1:0] address, logic [AxiRespW-1:0] response);
    if (response == RespOkay) responses.delete(beat_index(address));
    else responses[beat_index(address)] = response;
  endfunction

  function automatic logic [AxiRespW-1:0] response(logic [AddrW-1:0] address);
    longint unsigned index = beat_index(address);
    return responses.exists(index) ? responses[index] : RespOkay;
  endfunction

  // Records and descriptors
  function automatic void write_record(logic [AddrW-1:0] address, record_words_t words);
    for (int i = 0; i < RecordWords; i++) write_word(address + 4 * i, words[i]);
  endfunction

  function automatic void read_record(logic [AddrW-1:0] address, output record_words_t words);
    for (int i = 0; i < RecordWords; i++) words[i] = read_word(address + 4 * i);
  endfunction

  function automatic void write_desc(logic [AddrW-1:0] address, desc_words_t words);
    for (int i = 0; i < DescWords; i++) write_word(address + 4 * i, words[i]);
  endfunction

  function automatic void read_desc(logic [AddrW-1:0] address, output desc_words_t words);
    for (int i = 0; i < DescWords; i++) words[i] = read_word(address + 4 * i);
  endfunction

  function automatic bit record_error(logic [AddrW-1:0] address);
    return response(address) [1] || response(address + AddrW'(BeatBytes)) [1];
  endfunction
endclass
