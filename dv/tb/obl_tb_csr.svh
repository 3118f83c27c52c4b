// Register port driver

localparam logic [7:0] CSR_CTRL = 8'h00;
localparam logic [7:0] CSR_STATUS = 8'h08;
localparam logic [7:0] CSR_LOADS_RETIRED = 8'h10;
localparam logic [7:0] CSR_STORES_RETIRED = 8'h18;
localparam logic [7:0] CSR_LOADS_REEXEC = 8'h20;
localparam logic [7:0] CSR_MISSPEC = 8'h28;
localparam logic [7:0] CSR_REEXEC_MISS = 8'h30;
localparam logic [7:0] CSR_FLUSHES = 8'h38;
localparam logic [7:0] CSR_SB_FULL_CYCLES = 8'h40;
localparam logic [7:0] CSR_LOAD_REPLAYS = 8'h48;
localparam logic [7:0] CSR_BYPASS_DIRECT = 8'h50;
localparam logic [7:0] CSR_BYPASS_EXTRACT = 8'h58;
localparam logic [7:0] CSR_DELAYED = 8'h60;
localparam logic [7:0] CSR_RENAME_STALLS = 8'h68;
localparam logic [7:0] CSR_CAUSE_SSBF = 8'h70;
localparam logic [7:0] CSR_CAUSE_STAMP = 8'h78;
localparam logic [7:0] CSR_CAUSE_BYPASS = 8'h80;
localparam logic [7:0] CSR_CAUSE_AGED = 8'h88;

// CTRL bits and STATUS fields
localparam int CSR_CTRL_REEXEC_ALL_BIT = 0;
localparam int CSR_CTRL_PRED_ENABLE_BIT = 1;
localparam int CSR_CTRL_COUNT_ENABLE_BIT = 2;
localparam logic [63:0] CSR_CTRL_RESET = 64'h6;
localparam int CSR_STATUS_SSN_COMMIT_LSB = 0;
localparam int CSR_STATUS_SSN_DRAINED_LSB = 16;
localparam int CSR_STATUS_EVENT_COUNT_LSB = 32;

typedef enum int {
  CSR_CHECK_NONE,
  CSR_CHECK_EQ,
  CSR_CHECK_GE,
  CSR_CHECK_LE
} obl_tb_csr_check_e;

class obl_tb_csr_req;
  bit                write;
  logic [7:0]        addr;
  logic [63:0]       wdata;
  obl_tb_csr_check_e check;
  logic [63:0]       expected;
  string             name;
  logic [63:0]       rdata;
  bit                answered;
endclass

class obl_tb_csr;
  virtual obl_tb_if vif;
  obl_tb_csr_req    queue[$];
  obl_tb_csr_req    sent;
  longint           sent_cycle = -1;
  int               responses;

  function new(virtual obl_tb_if vif);
    this.vif = vif;
  endfunction

  function obl_tb_csr_req push(bit write, logic [7:0] addr, logic [63:0] wdata = '0,
                               obl_tb_csr_check_e check = CSR_CHECK_NONE,
                               logic [63:0] expected = '0, string name = "");
    obl_tb_csr_req req;
    req = new();
    req.write = write;
    req.addr = addr;
    req.wdata = wdata;
    req.check = check;
    req.expected = expected;
    req.name = name;
    queue.push_back(req);
    return req;
  endfunction

  function bit idle();
    return queue.size() == 0 && sent == null;
  endfunction

  function void drive(longint cycle, bit allowed);
    obl_csr_req_t req;
    req = '0;
    sent = null;
    if (allowed && queue.size() > 0) begin
      sent = queue.pop_front();
      req.valid = 1'b1;
      req.write = sent.write;
      req.addr = sent.addr;
      req.wdata = sent.wdata;
      sent_cycle = cycle;
    end
    vif.csr_lsu_req = req;
  endfunction

  // The response of the request sent last cycle
  obl_tb_csr_req waiting;

  function void sample(longint cycle, bit in_reset);
    obl_csr_resp_t resp;
    resp = vif.lsu_csr_resp;
    if (waiting != null) begin
      if (!resp.valid) tb_error($sformatf("no register response in the cycle after the request to %02h", waiting.addr));
      else begin
        responses++;
        waiting.rdata = resp.rdata;
        waiting.answered = 1;
        case (waiting.check)
          CSR_CHECK_EQ:
            if (resp.rdata != waiting.expected)
              tb_error($sformatf("register %s (%02h) reads %0h, expected %0h", waiting.name, waiting.addr, resp.rdata, waiting.expected));
          CSR_CHECK_GE:
            if (resp.rdata < waiting.expected)
              tb_error($sformatf("register %s (%02h) reads %0d, expected at least %0d", waiting.name, waiting.addr, resp.rdata, waiting.expected));
          CSR_CHECK_LE:
            if (resp.rdata > waiting.expected)
              tb_error($sformatf("register %s (%02h) reads %0d, expected at most %0d", waiting.name, waiting.addr, resp.rdata, waiting.expected));
          default: ;
        endcase
      end
    end else if (resp.valid && !in_reset) begin
      tb_error("register response without a request");
    end
    waiting = sent;
  endfunction
endclass
