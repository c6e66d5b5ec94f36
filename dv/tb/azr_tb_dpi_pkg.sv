// ============================================================================
// azr_tb_dpi_pkg.sv : model and stream imports for the testbench
// ============================================================================

package azr_tb_dpi_pkg;

  localparam int ADC_BITS = azr_pkg::ADC_W * azr_pkg::P;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  import "DPI-C" function void azr_m_reset(input int small_build);
  import "DPI-C" function void azr_m_apb_write(
    input int addr,
    input int data
  );
  import "DPI-C" function void azr_m_push_beat(
    input int start,
    input bit [ADC_BITS-1:0] adc
  );
  import "DPI-C" function int azr_m_sectors();
  import "DPI-C" function void azr_m_schedule_beat(output bit [127:0] beat);
  import "DPI-C" function void azr_m_data_beat(
    input int b,
    output bit [127:0] beat
  );
  import "DPI-C" function int azr_m_sector_complete(input int seq);
  import "DPI-C" function int azr_m_full_budget(input int seq);
  import "DPI-C" function int azr_m_replay_converged();
  import "DPI-C" function int azr_m_replay_standin();
  import "DPI-C" function void azr_m_clock(input longint cycle);
  import "DPI-C" function void azr_m_llr_beat(
    input int b,
    output bit [127:0] beat
  );

  // ==========================================================================
  // Case settings and sample stream
  // ==========================================================================

  import "DPI-C" function int azr_tb_case_load(input string path);
  import "DPI-C" function int azr_tb_case_set(
    input string key,
    input string value
  );
  import "DPI-C" function real azr_tb_case_get(input string key);
  import "DPI-C" function int azr_tb_stream_build(input int lanes);
  import "DPI-C" function int azr_tb_reg_count();
  import "DPI-C" function int azr_tb_reg_addr(input int index);
  import "DPI-C" function int azr_tb_reg_data(input int index);
  import "DPI-C" function int azr_tb_clock(output bit [47:0] adc);
  import "DPI-C" function int azr_tb_clock_sector();
  import "DPI-C" function void azr_tb_written_beat(
    input int sector,
    input int b,
    output bit [127:0] beat
  );
  import "DPI-C" function int azr_tb_special(input int sector);
  import "DPI-C" function int azr_tb_inverted_count(input int sector);
  import "DPI-C" function int azr_tb_inverted_info(
    input int sector,
    input int index
  );
  import "DPI-C" function int azr_tb_inverted_sectors();
  import "DPI-C" function int azr_tb_replay(
    input int seq,
    input bit [127:0] status_in,
    input int full_frame,
    input bit [127:0] schedule_in,
    output bit [127:0] status_exp
  );
  import "DPI-C" function int azr_tb_ready();
  import "DPI-C" function void azr_tb_report();

endpackage
