// HK limit monitor: register block to evaluation unit. Configuration and
// clear pulses one way (pulses in the APB access cycle), per-limit events
// and state, last sample, peak hold and violation counts the other.
interface elver_hkmon_cfg_if;
  import elver_pkg::*;
  import elver_hkmon_pkg::*;
  // Limit vectors: bit i the low limit of HKi, bit HK_INPUTS + i its high.
  logic [   LIMITS-1:0]                lim_en;
  logic [HK_INPUTS-1:0]                fmt_signed;
  logic [HK_INPUTS-1:0][PERSIST_W-1:0] persist;
  logic [HK_INPUTS-1:0][ SAMPLE_W-1:0] low;
  logic [HK_INPUTS-1:0][ SAMPLE_W-1:0] high;
  logic [HK_INPUTS-1:0][ SAMPLE_W-1:0] hyst;
  logic [   LIMITS-1:0]                clr_count;
  logic [HK_INPUTS-1:0]                clr_peak;

  logic [   LIMITS-1:0]                onset;
  logic [   LIMITS-1:0]                active;
  logic [HK_INPUTS-1:0][ SAMPLE_W-1:0] last;
  logic [HK_INPUTS-1:0][ SAMPLE_W-1:0] peak_min;
  logic [HK_INPUTS-1:0][ SAMPLE_W-1:0] peak_max;
  logic [HK_INPUTS-1:0]                peak_valid;
  logic [   LIMITS-1:0][ VCOUNT_W-1:0] vcount;

  modport regs(
      output lim_en,
      output fmt_signed,
      output persist,
      output low,
      output high,
      output hyst,
      output clr_count,
      output clr_peak,
      input onset,
      input active,
      input last,
      input peak_min,
      input peak_max,
      input peak_valid,
      input vcount
  );

  modport eval(
      input lim_en,
      input fmt_signed,
      input persist,
      input low,
      input high,
      input hyst,
      input clr_count,
      input clr_peak,
      output onset,
      output active,
      output last,
      output peak_min,
      output peak_max,
      output peak_valid,
      output vcount
  );
endinterface
