// AHB slave and arbiter model and APB driver of tb_sys. The slave keeps
// every word written; wait states, RETRY and one ERROR are random or set by
// a scenario. The APB driver reaches any region of the system address map.

localparam logic [1:0] RESP_OKAY = 2'b00;
localparam logic [1:0] RESP_ERROR = 2'b01;
localparam logic [1:0] RESP_RETRY = 2'b10;

// ------------------------------------------- AHB slave and arbiter
// Random wait states (0 .. ahb_wait_max), rare RETRY (retry_pm per mille),
// one directed ERROR; grant 0 .. grant_delay_max cycles after HBUSREQ. A
// scenario may set the limits to 0: no wait state, HGRANT in the cycle of
// HBUSREQ.
logic [31:0] mem[int unsigned];
bit dp_active = 1'b0;
logic [31:0] dp_addr;
int unsigned dp_cycles, dp_wait;
logic [1:0] dp_resp;
int unsigned req_run = 0, grant_delay = 0;
int error_after = -1;
int unsigned retry_pm = 20;
int unsigned ahb_wait_max = 3;
int unsigned grant_delay_max = 3;
int unsigned seen_retry = 0, seen_error = 0;
// The bus of the cycle before the last edge.
logic hready_q, hbusreq_q;
logic [1:0] htrans_q, hresp_q;
logic [31:0] haddr_q, hwdata_q;

always @(negedge clk) begin
  // The edge just passed (values of the cycle before it were stable).
  if (!rst_n) begin
    dp_active = 1'b0;
    req_run   = 0;
  end else begin
    if (hready_q) begin
      if (dp_active && hresp_q == RESP_OKAY) mem[dp_addr] = hwdata_q;
      dp_active = htrans_q[1];
      if (dp_active) begin
        dp_addr   = haddr_q;
        dp_cycles = 0;
        dp_wait   = $urandom_range(ahb_wait_max, 0);
        dp_resp   = RESP_OKAY;
        if (error_after == 0) begin
          dp_resp = RESP_ERROR;
          seen_error++;
        end else if ($urandom_range(999, 0) < retry_pm) begin
          dp_resp = RESP_RETRY;
          seen_retry++;
        end
        if (error_after >= 0) error_after--;
      end
    end else if (dp_active) begin
      dp_cycles++;
    end
    if (hbusreq_q) req_run++;
    else begin
      req_run = 0;
      grant_delay = $urandom_range(grant_delay_max, 0);
    end
  end
  if (dp_active && dp_cycles < dp_wait) begin
    ahb_hready = 1'b0;
    ahb_hresp  = RESP_OKAY;
  end else if (dp_active && dp_resp != RESP_OKAY) begin
    ahb_hready = dp_cycles > dp_wait;
    ahb_hresp  = dp_resp;
  end else begin
    ahb_hready = 1'b1;
    ahb_hresp  = RESP_OKAY;
  end
  ahb_hgrant = ahb_hbusreq && req_run >= grant_delay;
end

always @(posedge clk) begin
  hready_q  <= ahb_hready;
  hresp_q   <= ahb_hresp;
  htrans_q  <= ahb_htrans;
  haddr_q   <= ahb_haddr;
  hwdata_q  <= ahb_hwdata;
  hbusreq_q <= ahb_hbusreq;
end

// ---------------------------------------------------- APB driver
task automatic apb(bit write, logic [15:0] addr, logic [31:0] data, output logic [31:0] rdata,
                   output bit err);
  @(negedge clk);
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = write;
  apb_paddr = addr;
  apb_pwdata = data;
  @(negedge clk);
  apb_penable = 1'b1;
  #1;
  if (!apb_pready) fail($sformatf("APB %h: PREADY low in the access phase", addr));
  rdata = apb_prdata;
  err   = apb_pslverr;
  @(negedge clk);
  apb_psel = 1'b0;
  apb_penable = 1'b0;
endtask

task automatic apb_write(logic [15:0] addr, logic [31:0] data);
  logic [31:0] rdata;
  bit err;
  apb(1'b1, addr, data, rdata, err);
  if (err) fail($sformatf("APB write %h = %h refused", addr, data));
endtask

task automatic apb_read(logic [15:0] addr, output logic [31:0] rdata);
  bit err;
  apb(1'b0, addr, '0, rdata, err);
  if (err) fail($sformatf("APB read %h refused", addr));
endtask
