// elver-seq system top: the APB address map of the companion blocks' register
// regions (system page, section "APB address map").
package elver_sys_pkg;
  // System APB: PADDR[15:0]; PADDR[15:12] selects a 4 KB region, PADDR[11:0]
  // is the offset seen by the region's slave.
  localparam int unsigned SYS_APB_AW = 16;
  localparam int unsigned REGION_AW = 12;
  localparam int unsigned REGION_SEL_W = SYS_APB_AW - REGION_AW;
  localparam logic [REGION_SEL_W-1:0] REGION_DRAIN = 4'h0;
  localparam logic [REGION_SEL_W-1:0] REGION_HKMON = 4'h1;
  localparam logic [REGION_SEL_W-1:0] REGION_TSYNC = 4'h2;
  localparam logic [REGION_SEL_W-1:0] REGION_MBIST = 4'h3;
  localparam int unsigned APB_SLAVES = 4;
endpackage
