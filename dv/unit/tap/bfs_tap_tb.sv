module bfs_tap_tb
  import bfs_pkg::*;
(
    input  logic                       tck,
    input  logic                       trst_n,
    input  logic                       tms,
    input  logic                       tdi,
    output logic                       tdo,
    output logic                       tdo_oe,
    output logic                       tap_reset,
    output logic [                3:0] state,
    input  logic                       sys_ready,
    output logic                       cmd_valid,
    input  logic                       cmd_ready,
    output logic [                2:0] cmd_op,
    output logic [    LEVEL_WIDTH-1:0] cmd_level,
    output logic [ CFG_ADDR_WIDTH-1:0] cmd_addr,
    output logic [      TAG_WIDTH-1:0] cmd_data,
    input  logic                       snapshot_valid,
    input  logic [   STATUS_WIDTH-1:0] status,
    input  logic [    NONCE_WIDTH-1:0] nonce,
    input  logic [DEVICE_ID_WIDTH-1:0] device_id,
    input  logic [    LEVEL_WIDTH-1:0] nonce_level,
    input  logic [   SERIAL_WIDTH-1:0] nonce_serial,
    input  logic                       nonce_valid,
    input  logic [ CFG_ADDR_WIDTH-1:0] cfg_read_addr,
    input  logic [ CFG_DATA_WIDTH-1:0] cfg_read_data,
    input  logic                       cfg_read_valid
);

  tap_cmd_t      command;
  tap_snapshot_t snapshot;

  always_comb begin
    snapshot = '0;
    snapshot.status = status_t'(status);
    snapshot.nonce = nonce;
    snapshot.device_id = device_id;
    snapshot.nonce_level = level_e'(nonce_level);
    snapshot.nonce_serial = nonce_serial;
    snapshot.nonce_valid = nonce_valid;
    snapshot.cfg_read_addr = cfg_read_addr;
    snapshot.cfg_read_data = cfg_read_data;
    snapshot.cfg_read_valid = cfg_read_valid;
  end

  bfs_tap u_tap (
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_oe(tdo_oe),
      .tap_reset_o(tap_reset),
      .sys_ready_i(sys_ready),
      .cmd_valid_o(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_o(command),
      .snapshot_valid_i(snapshot_valid),
      .snapshot_i(snapshot)
  );

  assign cmd_op = command.op;
  assign cmd_level = command.level;
  assign cmd_addr = command.addr;
  assign cmd_data = command.data;

  // controller state, read by the harness against the IEEE 1149.1 table
  assign state = u_tap.state_q;

endmodule
