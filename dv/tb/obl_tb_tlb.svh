// Data TLB: a page table, resident entries, walks that fill after a delay

class obl_tb_page;
  longint unsigned   vpn;
  obl_ppn_t          ppn;
  obl_tb_page_kind_e kind;
endclass

class obl_tb_tlb;
  virtual obl_tb_if vif;
  obl_tb_cfg        cfg;
  obl_tb_rand       rnd;
  obl_tb_page       pages[longint unsigned];
  bit               resident[longint unsigned];
  longint           fill_due[longint unsigned];
  obl_tlb_resp_t    load_next[LOAD_PIPES];
  obl_tlb_resp_t    commit_next[COMMIT_TLB_PORTS];
  int               misses;

  function new(virtual obl_tb_if vif, obl_tb_cfg cfg, obl_tb_rand rnd);
    obl_tb_page page;
    this.vif = vif;
    this.cfg = cfg;
    this.rnd = rnd;
    foreach (cfg.page_vpn[i]) begin
      page = new();
      page.vpn = cfg.page_vpn[i];
      page.ppn = PPN_W'(64'h2000 + 64'(i) * 64'h35 + 64'(rnd.range(0, 3)) * 64'h400);
      page.kind = cfg.page_kind[i];
      pages[page.vpn] = page;
      if (rnd.chance(cfg.pct_tlb_present)) resident[page.vpn] = 1;
    end
    // The page after each normal page, for accesses split across pages, on another physical page
    if (cfg.pct_split > 0)
      foreach (cfg.page_vpn[i]) if (cfg.page_kind[i] == PAGE_NORMAL)
        void'(add_page(cfg.page_vpn[i] + 1, PPN_W'(64'h3000 + 64'(i) * 64'h47), PAGE_NORMAL));
    foreach (load_next[p]) load_next[p] = '0;
    foreach (commit_next[p]) commit_next[p] = '0;
  endfunction

  function obl_tb_page add_page(longint unsigned vpn, obl_ppn_t ppn, obl_tb_page_kind_e kind);
    obl_tb_page page;
    page = new();
    page.vpn = vpn;
    page.ppn = ppn;
    page.kind = kind;
    pages[vpn] = page;
    if (rnd.chance(cfg.pct_tlb_present)) resident[vpn] = 1;
    return page;
  endfunction

  // Pages outside the table translate one to one and raise an access fault
  function obl_tb_page page_of(longint unsigned vaddr);
    obl_tb_page page;
    longint unsigned vpn;
    vpn = vaddr >> 12;
    if (pages.exists(vpn)) return pages[vpn];
    page = new();
    page.vpn = vpn;
    page.ppn = PPN_W'(vpn);
    page.kind = PAGE_ACCESS;
    pages[vpn] = page;
    return page;
  endfunction

  function logic [55:0] translate(longint unsigned vaddr);
    obl_tb_page page;
    page = page_of(vaddr);
    return {page.ppn, vaddr[11:0]};
  endfunction

  function obl_tlb_resp_t respond(obl_tlb_req_t req, longint cycle);
    obl_tlb_resp_t resp;
    obl_tb_page page;
    longint unsigned vpn;
    resp = '0;
    if (!req.valid) return resp;
    resp.valid = 1'b1;
    vpn = 64'(req.vpn);
    page = page_of(vpn << 12);
    if (!resident.exists(vpn)) begin
      misses++;
      if (!fill_due.exists(vpn)) fill_due[vpn] = cycle + rnd.range(cfg.tlb_fill_min, cfg.tlb_fill_max);
      return resp;
    end
    resp.hit = 1'b1;
    resp.ppn = page.ppn;
    resp.page_fault = page.kind == PAGE_FAULT || (req.is_store && page.kind == PAGE_READ_ONLY);
    resp.access_fault = page.kind == PAGE_ACCESS;
    return resp;
  endfunction

  function void drive();
    obl_tlb_resp_t [LOAD_PIPES-1:0] load_resp;
    obl_tlb_resp_t [COMMIT_TLB_PORTS-1:0] commit_resp;
    for (int p = 0; p < LOAD_PIPES; p++) load_resp[p] = load_next[p];
    for (int p = 0; p < COMMIT_TLB_PORTS; p++) commit_resp[p] = commit_next[p];
    vif.tlb_lsu_load_resp_ld2 = load_resp;
    vif.tlb_lsu_commit_resp_c4 = commit_resp;
  endfunction

  function void sample(longint cycle);
    longint unsigned done_vpns[$];
    obl_tlb_req_t req;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      req = vif.lsu_tlb_load_req_ld1[p];
      if (req.valid && req.is_store) tb_error($sformatf("load pipe %0d DTLB lookup marked as a store", p));
      load_next[p] = respond(req, cycle);
    end
    for (int p = 0; p < COMMIT_TLB_PORTS; p++) begin
      req = vif.lsu_tlb_commit_req_c3[p];
      if (req.valid && req.is_store != (p >= COMMIT_LOAD_LANES))
        tb_error($sformatf("commit DTLB port %0d lookup has is_store %0b", p, req.is_store));
      commit_next[p] = respond(req, cycle);
    end

    // Walks and random replacement
    foreach (fill_due[vpn]) if (fill_due[vpn] <= cycle) done_vpns.push_back(vpn);
    foreach (done_vpns[i]) begin
      resident[done_vpns[i]] = 1;
      fill_due.delete(done_vpns[i]);
    end
    if (rnd.chance_pm(cfg.tlb_evict_pm) && resident.num() > 0) begin
      longint unsigned keys[$];
      foreach (resident[vpn]) keys.push_back(vpn);
      resident.delete(keys[rnd.range(0, keys.size() - 1)]);
    end
  endfunction

  function void make_all_resident();
    foreach (pages[vpn]) resident[vpn] = 1;
  endfunction
endclass
