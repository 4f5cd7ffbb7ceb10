// Command queue pushes and completion pops between hdp_regs and hdp_seq.
interface hdp_cmd_if #(
    parameter int unsigned NUM_CHANNELS = 4
);
  import hdp_pkg::*;

  logic push;
  hdp_cmd_t cmd;
  logic full;
  logic [4:0] queue_count;

  logic compl_valid;  // head of the completion FIFO
  hdp_compl_t compl;
  logic compl_pop;
  logic [4:0] compl_count;
  logic compl_pushed;  // pulse, a record entered the FIFO

  logic [NUM_CHANNELS-1:0] snapshot;  // pulse, STATUS executed
  hdp_chan_status_t [NUM_CHANNELS-1:0] status;
  logic [NUM_CHANNELS-1:0] poly_staged;
  logic [NUM_CHANNELS-1:0] lut_staged;
  logic [NUM_CHANNELS-1:0] commit_armed;  // a commit or rollback is armed or its tag in flight
  logic [NUM_CHANNELS-1:0] lease_held;
  logic [NUM_CHANNELS-1:0] capture_valid;
  logic [NUM_CHANNELS-1:0] capture_aligned;
  logic [NUM_CHANNELS-1:0] solve_pending;  // a SOLVE of the channel is queued or running
  logic [NUM_CHANNELS-1:0] chan_idle;  // IDLE with no command queued or running
  logic [NUM_CHANNELS-1:0] mode_change;  // pulse, WIDE_MODE change of the pair, a cycle before flush

  modport regs(
      output push,
      output cmd,
      output compl_pop,
      input full,
      input queue_count,
      input compl_valid,
      input compl,
      input compl_count,
      input compl_pushed,
      input snapshot,
      input status,
      input poly_staged,
      input lut_staged,
      input commit_armed,
      input lease_held,
      input capture_valid,
      input capture_aligned,
      input solve_pending,
      input chan_idle,
      output mode_change
  );
  modport seq(
      input push,
      input cmd,
      input compl_pop,
      output full,
      output queue_count,
      output compl_valid,
      output compl,
      output compl_count,
      output compl_pushed,
      output snapshot,
      output status,
      output poly_staged,
      output lut_staged,
      output commit_armed,
      output lease_held,
      output capture_valid,
      output capture_aligned,
      output solve_pending,
      output chan_idle,
      input mode_change
  );
endinterface
