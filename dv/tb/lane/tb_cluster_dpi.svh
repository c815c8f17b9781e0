// =============================================================================
// tb_cluster_dpi.svh : reference model imports for the cluster benches
// =============================================================================
`ifndef TB_CLUSTER_DPI_SVH
`define TB_CLUSTER_DPI_SVH

// -----------------------------------------------------------------------------
// Scenario
// -----------------------------------------------------------------------------
import "DPI-C" function int sn_model_open(input string path);
import "DPI-C" function int sn_model_channel(
  input int index,
  output int chan,
  output int lane,
  output int band,
  output int part,
  output longint start,
  output int dumps,
  output int deadline_zero
);
import "DPI-C" function int sn_model_cfg(
  input int chan,
  input int word
);
import "DPI-C" function void sn_model_split(
  output int data,
  output int pilot
);
import "DPI-C" function int sn_model_code_count();
import "DPI-C" function void sn_model_code(
  input int index,
  output int pilot,
  output int addr,
  output longint data
);
import "DPI-C" function int sn_model_meas_count();
import "DPI-C" function void sn_model_meas(
  input int index,
  output int seq,
  output longint s0,
  output longint s1,
  output longint s2,
  output longint s3
);
import "DPI-C" function longint sn_model_write_index(input int band);
import "DPI-C" function int sn_model_ring_word(
  input int band,
  input longint word,
  output bit [511:0] data,
  output bit [31:0] blank
);

// -----------------------------------------------------------------------------
// Commands, updates and jobs
// -----------------------------------------------------------------------------
import "DPI-C" function int sn_model_command(
  input  int chan,
  input  int epoch,
  output int flags,
  output int carr_rate,
  output int code_rate,
  output int carr_phase,
  output int jump,
  output int slew
);
import "DPI-C" function int sn_model_update(
  input  int chan,
  input  int epoch,
  input  int gen,
  output int is_null,
  output int entry_epoch,
  output int carr_rate,
  output int code_rate,
  output int jump
);
import "DPI-C" function int sn_model_update_sec(
  input  int chan,
  input  int epoch,
  input  int gen,
  output int sec_index
);
import "DPI-C" function int sn_model_job(
  input int chan,
  input int gen,
  input int part,
  input int band,
  input longint start,
  input int epoch_start,
  input int epoch,
  input int deadline_miss,
  input int meas_valid,
  input int meas_seq,
  input longint meas_sample
);
import "DPI-C" function void sn_model_restart(input int chan);
import "DPI-C" function int sn_model_job_samples();
import "DPI-C" function void sn_model_job_info(
  output int jump,
  output int held,
  output int blanked,
  output int slewed,
  output int secondary_edge
);
import "DPI-C" function void sn_model_wb(
  output longint next_start,
  output int next_epoch_start,
  output int next_epoch,
  output int overrun,
  output int stopped
);
import "DPI-C" function void sn_model_dump(
  output int epoch,
  output int mode,
  output int saturated,
  output int deadline_miss,
  output int overrun,
  output int sample_count,
  output longint end_sample
);
import "DPI-C" function int sn_model_dump_sec_on();
import "DPI-C" function int sn_model_job_sec_loaded();
import "DPI-C" function void sn_model_dump_acc(
  input  int tap,
  output int acc_i,
  output int acc_q
);
import "DPI-C" function void sn_model_dump_meas(
  output int valid,
  output int seq,
  output int code_epoch,
  output int code_chip,
  output int code_frac,
  output int carr_cycles,
  output int carr_frac
);
import "DPI-C" function int sn_model_code_chip(
  input int chan,
  input int generator,
  input longint lane_chip,
  output int zero,
  output int primary_start,
  output int secondary_start
);

`endif
