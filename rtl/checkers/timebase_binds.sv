// Attaches the time base checker to every instance of elver_timebase,
// through its time bus and time-load port.
bind elver_timebase elver_timebase_chk #(
    .FINE_DIV_P(FINE_DIV_P)
) u_timebase_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .host_load      (tbase.load),
    .host_coarse    (tbase.load_coarse),
    .host_fine      (tbase.load_fine),
    .port_load      (tload.load),
    .port_coarse    (tload.load_coarse),
    .port_fine      (tload.load_fine),
    .port_host_load (tload.host_load),
    .port_coarse_out(tload.coarse),
    .port_fine_out  (tload.fine),
    .port_presc_out (tload.presc),
    .coarse         (tbase.coarse),
    .fine           (tbase.fine),
    .presc          (tbase.presc),
    .port_loaded    (tbase.port_loaded)
);
