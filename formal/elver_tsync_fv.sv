// Formal harness: elver_tsync_top driving an elver_timebase through the
// time-load port, with free pins and a free host load; fine time and
// prescaler are zero after an accepted pulse's load, and one load source
// acts on an edge.
module elver_tsync_fv
  import elver_pkg::*;
#(
    parameter int unsigned FINE_DIV_P = 4,
    parameter int unsigned NB_SECOND_DESYNC_P = 3
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                sync_i,
    input logic                apb_psel_i,
    input logic                apb_penable_i,
    input logic                apb_pwrite_i,
    input logic [        11:0] apb_paddr_i,
    input logic [        31:0] apb_pwdata_i,
    input logic                host_load,
    input logic [COARSE_W-1:0] host_coarse,
    input logic [  FINE_W-1:0] host_fine
);

  localparam logic [PRESC_W-1:0] PRESC_LAST = PRESC_W'(FINE_DIV_P - 1);
  localparam logic [FINE_W-1:0] FINE_LAST = '1;

  elver_time_if time_bus ();
  elver_tload_if tload_bus ();

  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;
  logic        irq;
  logic        desync;

  elver_tsync_top #(
      .FINE_DIV_P        (FINE_DIV_P),
      .NB_SECOND_DESYNC_P(NB_SECOND_DESYNC_P)
  ) u_tsync (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sync_i          (sync_i),
      .apb_psel_i      (apb_psel_i),
      .apb_penable_i   (apb_penable_i),
      .apb_pwrite_i    (apb_pwrite_i),
      .apb_paddr_i     (apb_paddr_i),
      .apb_pwdata_i    (apb_pwdata_i),
      .apb_prdata_o    (apb_prdata),
      .apb_pready_o    (apb_pready),
      .apb_pslverr_o   (apb_pslverr),
      .tload_load_o    (tload_bus.load),
      .tload_coarse_o  (tload_bus.load_coarse),
      .tload_fine_o    (tload_bus.load_fine),
      .time_coarse_i   (tload_bus.coarse),
      .time_fine_i     (tload_bus.fine),
      .time_presc_i    (tload_bus.presc),
      .time_host_load_i(tload_bus.host_load),
      .irq_o           (irq),
      .desync_o        (desync)
  );

  assign time_bus.load        = host_load;
  assign time_bus.load_coarse = host_coarse;
  assign time_bus.load_fine   = host_fine;

  elver_timebase #(
      .FINE_DIV_P(FINE_DIV_P)
  ) u_timebase (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tbase (time_bus.src),
      .tload (tload_bus.tbase)
  );

  // Outputs that no property here reads; the instances stay complete.
  logic unused_outputs;
  assign unused_outputs = ^{apb_prdata, apb_pready, apb_pslverr, irq, time_bus.port_loaded};

  // The accepted pulse of the decision cycle, by hierarchical reference.
  logic accept;
  logic reject;
  logic miss;
  logic desync_q;
  logic [15:0] desync_cnt;
  assign accept     = u_tsync.u_ctrl.accept;
  assign reject     = u_tsync.u_ctrl.reject;
  assign miss       = u_tsync.u_ctrl.miss;
  assign desync_q   = u_tsync.u_ctrl.desync_q;
  assign desync_cnt = u_tsync.u_ctrl.desync_cnt_q;

  logic [COARSE_W-1:0] coarse;
  logic [  FINE_W-1:0] fine;
  logic [ PRESC_W-1:0] presc;
  assign coarse = time_bus.coarse;
  assign fine   = time_bus.fine;
  assign presc  = time_bus.presc;

  // The winner of the next edge (sequencer specification, section 11: host
  // LOAD_TIME, then the time-load port, then the tick) and its value.
  logic                tick_due;
  logic [COARSE_W-1:0] want_coarse;
  logic [  FINE_W-1:0] want_fine;
  logic [ PRESC_W-1:0] want_presc;
  assign tick_due = presc == PRESC_LAST;
  always_comb begin
    if (host_load) begin
      want_coarse = host_coarse;
      want_fine   = host_fine;
      want_presc  = '0;
    end else if (tload_bus.load) begin
      want_coarse = tload_bus.load_coarse;
      want_fine   = tload_bus.load_fine;
      want_presc  = '0;
    end else if (tick_due) begin
      want_coarse = coarse + COARSE_W'(fine == FINE_LAST);
      want_fine   = fine + 1'b1;
      want_presc  = '0;
    end else begin
      want_coarse = coarse;
      want_fine   = fine;
      want_presc  = presc + 1'b1;
    end
  end

  // The APB requester's rules (AMBA 3 APB): an access phase follows a setup
  // phase with the same address, direction and write data.
  logic        apb_setup_q;
  logic [11:0] apb_paddr_q;
  logic        apb_pwrite_q;
  logic [31:0] apb_pwdata_q;
  always_ff @(posedge clk_i) begin
    apb_setup_q  <= apb_psel_i && !apb_penable_i;
    apb_paddr_q  <= apb_paddr_i;
    apb_pwrite_q <= apb_pwrite_i;
    apb_pwdata_q <= apb_pwdata_i;
  end

  // History of the last cycle.
  logic                valid_q;
  logic                accept_go_q;
  logic                port_go_q;
  logic                request_q;
  logic                port_lost_q;
  logic                tick_lost_q;
  logic [COARSE_W-1:0] port_coarse_q;
  logic [COARSE_W-1:0] want_coarse_q;
  logic [  FINE_W-1:0] want_fine_q;
  logic [ PRESC_W-1:0] want_presc_q;
  always_ff @(posedge clk_i) begin
    valid_q       <= rst_ni;
    accept_go_q   <= accept && !host_load;
    port_go_q     <= tload_bus.load && !host_load;
    request_q     <= tload_bus.load;
    port_lost_q   <= tload_bus.load && host_load;
    tick_lost_q   <= tick_due && tload_bus.load && !host_load;
    port_coarse_q <= tload_bus.load_coarse;
    want_coarse_q <= want_coarse;
    want_fine_q   <= want_fine;
    want_presc_q  <= want_presc;
  end

  // The solver's first state is arbitrary; the first cycle is a reset cycle
  // and states before its edge are not reachable ones.
  /* verilator lint_off PROCASSINIT */
  logic first_cycle_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else if (valid_q) begin
      if (apb_psel_i && apb_penable_i) begin
        assume (apb_setup_q && (apb_paddr_i == apb_paddr_q) && (apb_pwrite_i == apb_pwrite_q)
            && (apb_pwdata_i == apb_pwdata_q));
      end
      // An accepted pulse with no host load raises the load request on the
      // next edge (time-sync page, section 4), fine 0.
      a_accept_request : assert (tload_bus.load == accept_go_q);
      a_request_fine_zero : assert (tload_bus.load_fine == '0);
      // The port's load that no host load overrides leaves fine time and
      // prescaler at zero and coarse at the load value (sections 11, 17).
      a_sync_load_zero :
      assert (!port_go_q || ((fine == '0) && (presc == '0) && (coarse == port_coarse_q)));
      // Only the winner of the last edge acted: no mix of two sources, no
      // tick on top of a load.
      a_one_source :
      assert ((coarse == want_coarse_q) && (fine == want_fine_q) && (presc == want_presc_q));
      // The request is one cycle long; one decision a cycle; desync_o is
      // high exactly while the count stands at NB_SECOND_DESYNC_P (time-sync
      // page, sections 4, 7 and 8).
      a_request_one_cycle : assert (!(request_q && tload_bus.load));
      a_one_event : assert (!(accept && reject) && !(accept && miss) && !(reject && miss));
      a_desync_count : assert (desync_q == (desync_cnt == 16'(NB_SECOND_DESYNC_P)));
      a_desync_pin : assert (desync == desync_q);
      // Reachability of the antecedents, for the cover task.
      c_sync_load : cover (port_go_q);
      c_sync_load_on_tick : cover (tick_lost_q);
      c_port_lost_to_host : cover (port_lost_q);
      c_accept_with_host_load : cover (accept && host_load);
      c_desync : cover (desync);
    end
  end

endmodule
