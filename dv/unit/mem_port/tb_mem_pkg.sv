// Memory port testbench helpers

package tb_mem_pkg;

  // Mix a word into a 32-bit hash
  function automatic logic [31:0] mix(logic [31:0] value, logic [31:0] salt);
    logic [31:0] h;
    h = value ^ (salt * 32'h9E37_79B9);
    h = h ^ (h >> 16);
    h = h * 32'h85EB_CA6B;
    h = h ^ (h >> 13);
    h = h * 32'hC2B2_AE35;
    h = h ^ (h >> 16);
    return h;
  endfunction

  // Contents of a 32-byte word that was never written
  function automatic logic [255:0] fill_pattern(logic [39:0] addr);
    logic [255:0] word;
    for (int j = 0; j < 8; j++) begin
      word[32*j+:32] = mix(addr[39:8] ^ {24'd0, addr[7:5], 5'(j)}, 32'h5151_0000 + 32'(j));
    end
    return word;
  endfunction

  // Response of a burst: 0 OKAY, 2 SLVERR, 3 DECERR (only when errors are injected)
  function automatic logic [1:0] error_resp(logic [39:0] addr, int unsigned one_in);
    logic [31:0] h;
    if (one_in == 0) return 2'b00;
    h = mix(addr[31:0], {24'd0, addr[39:32]});
    if ((h % one_in) != 0) return 2'b00;
    return h[20] ? 2'b11 : 2'b10;
  endfunction

  // FNV-1a hash of a seed name
  function automatic int unsigned seed_hash(string name);
    int unsigned h;
    h = 32'h811C_9DC5;
    for (int i = 0; i < name.len(); i++) begin
      h = (h ^ 32'(name[i])) * 32'h0100_0193;
    end
    return h;
  endfunction

endpackage
