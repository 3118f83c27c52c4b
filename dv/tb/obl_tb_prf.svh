// Physical register file with the engine's read and write ports

class obl_tb_prf;
  virtual obl_tb_if vif;
  logic [63:0] value[PREG_COUNT];
  longint      ready_at[PREG_COUNT];
  obl_data_t   load_read_next[LOAD_PIPES];
  obl_data_t   commit_read_next[COMMIT_READ_PORTS];

  function new(virtual obl_tb_if vif);
    this.vif = vif;
    foreach (value[i]) begin
      value[i] = '0;
      ready_at[i] = 0;
    end
  endfunction

  function void drive();
    obl_data_t [LOAD_PIPES-1:0] load_data;
    obl_data_t [COMMIT_READ_PORTS-1:0] commit_data;
    for (int p = 0; p < LOAD_PIPES; p++) load_data[p] = load_read_next[p];
    for (int r = 0; r < COMMIT_READ_PORTS; r++) commit_data[r] = commit_read_next[r];
    vif.prf_lsu_load_read_data_ld1 = load_data;
    vif.prf_lsu_commit_read_data_c2 = commit_data;
  endfunction

  // Reads see the file as it stood at the start of the cycle, so call this before any write
  function void capture_reads();
    for (int p = 0; p < LOAD_PIPES; p++)
      load_read_next[p] = read(vif.lsu_prf_load_read_tag_ld0[p]);
    for (int r = 0; r < COMMIT_READ_PORTS; r++)
      commit_read_next[r] = read(vif.lsu_prf_commit_read_tag_c1[r]);
  endfunction

  function logic [63:0] read(obl_preg_t tag);
    if (tag >= PREG_COUNT) return 64'hDEAD_BEEF_DEAD_BEEF;
    return value[tag];
  endfunction

  function void write(obl_preg_t tag, logic [63:0] data, longint cycle);
    if (tag >= PREG_COUNT) begin
      tb_error($sformatf("PRF write to tag %0d outside the file", tag));
      return;
    end
    value[tag] = data;
    if (ready_at[tag] > cycle + 1) ready_at[tag] = cycle + 1;
  endfunction
endclass
