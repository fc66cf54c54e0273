// Syndrome store of the staircase window: the 32-bit state of every component of five sets.
// Sets sit in slots given out by the scheduler, and a component lives in lane c mod 16, entry
// c div 16. Arrival row states and column loads are written directly, crossing updates pass
// through two lane queues (one into the arriving set, one for the others) that drain one
// entry a cycle, and own clears of accepted decodes go straight in.
module dsn_syndrome_store #(
    parameter dsn_fec_pkg::dsn_cfg_t CFG = dsn_fec_pkg::DSN_CFG,
    parameter int unsigned NEAR_DEPTH = 16,
    parameter int unsigned ARRIVING_DEPTH = 32,
    parameter type row_syn_t = dsn_fec_pkg::row_syn_t,
    parameter type col_load_t = dsn_fec_pkg::col_load_t,
    parameter type upd_t = dsn_sched_pkg::store_upd_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned GROUPS = dsn_fec_pkg::groups_per_set(CFG),
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned COMPS = LANES * GROUPS,
    localparam int unsigned STATE_W = dsn_fec_pkg::state_width(CFG),
    localparam int unsigned BLOCK_SIZE = CFG.block_size,
    localparam int unsigned BLOCK_ROW_W = $clog2(BLOCK_SIZE)
) (
    input logic clk,
    input logic rst_n,
    // arrival
    input row_syn_t [dsn_fec_pkg::ARRIVAL_ROWS-1:0] row_syn_i,
    input dsn_sched_pkg::slot_t [dsn_sched_pkg::TAGS-1:0] tag_slot_i,
    input logic [dsn_sched_pkg::TAGS-1:0] tag_mapped_i,
    // The scheduler maps the column load to a slot, so only its states are read here.
    // verilator lint_off UNUSEDSIGNAL
    input col_load_t col_load_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic col_valid_i,
    input dsn_sched_pkg::slot_t col_slot_i,
    input logic clear_valid_i,
    input dsn_sched_pkg::slot_t clear_slot_i,
    // decode results
    input upd_t [LANES-1:0] own_i,
    input logic [LANES-1:0] fail_i,
    input upd_t [LANES-1:0][dsn_sched_pkg::UPD_PORTS-1:0] upd_i,
    input dsn_sched_pkg::slot_t arriving_slot_i,
    output logic [LANES-1:0] lane_ready_o,
    // group read
    input dsn_sched_pkg::slot_t read_slot_i,
    input logic [GROUP_W-1:0] read_entry_i,
    output logic [LANES-1:0][STATE_W-1:0] read_state_o,
    // flags
    output logic [dsn_sched_pkg::SLOTS-1:0][GROUPS-1:0] group_nonzero_o,
    output logic [dsn_sched_pkg::SLOTS-1:0][GROUPS-1:0] group_active_o,
    output logic [dsn_sched_pkg::SLOTS-1:0][COMPS-1:0] comp_nonzero_o,
    output logic [dsn_sched_pkg::SLOTS-1:0] slot_busy_o,
    output logic queues_empty_o
);

  import dsn_fec_pkg::*;
  import dsn_sched_pkg::*;

  localparam int unsigned NEAR_LEVEL_W = $clog2(NEAR_DEPTH + 1);
  localparam int unsigned ARRIVING_LEVEL_W = $clog2(ARRIVING_DEPTH + 1);

  // Arrival rows to lanes. A parity word holds 16 consecutive slots, so a lane sees at most
  // two rows in a cycle, one from each block at a block boundary. Rows of a block whose start
  // the scheduler never saw (after a reset, or at lock in mid-block) have no slot and are
  // dropped, because that block is never protected.
  upd_t [LANES-1:0][1:0] row_upd;

  always_comb begin
    row_upd = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned index = 0; index < ARRIVAL_ROWS; index++) begin
        if (row_syn_i[index].valid && row_syn_i[index].row[LANE_W-1:0] == LANE_W'(lane)
            && tag_mapped_i[row_syn_i[index].block]) begin
          if (!row_upd[lane][0].valid) begin
            row_upd[lane][0].valid = 1'b1;
            row_upd[lane][0].slot  = tag_slot_i[row_syn_i[index].block];
            row_upd[lane][0].entry = row_syn_i[index].row[BLOCK_ROW_W-1:LANE_W];
            row_upd[lane][0].value = row_syn_i[index].state;
          end else if (!row_upd[lane][1].valid) begin
            row_upd[lane][1].valid = 1'b1;
            row_upd[lane][1].slot  = tag_slot_i[row_syn_i[index].block];
            row_upd[lane][1].entry = row_syn_i[index].row[BLOCK_ROW_W-1:LANE_W];
            row_upd[lane][1].value = row_syn_i[index].state;
          end
        end
      end
    end
  end

  // Lanes
  logic [LANES-1:0][SLOTS-1:0] near_busy;
  logic [LANES-1:0][SLOTS-1:0] arriving_busy;
  logic [LANES-1:0][SLOTS-1:0][GROUPS-1:0] lane_nonzero;
  logic [LANES-1:0][SLOTS-1:0][GROUPS-1:0] lane_active;
  logic [LANES-1:0][NEAR_LEVEL_W-1:0] near_level;
  logic [LANES-1:0][ARRIVING_LEVEL_W-1:0] arriving_level;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    upd_t [UPD_PORTS-1:0]              merged;
    upd_t [UPD_PORTS-1:0]              near_push;
    upd_t [UPD_PORTS-1:0]              arriving_push;
    upd_t                              near_pop;
    upd_t                              arriving_pop;
    logic                              near_ready;
    logic                              arriving_ready;
    logic [   GROUPS-1:0][STATE_W-1:0] col_state;

    dsn_store_merge #(
        .upd_t(upd_t)
    ) u_merge (
        .upd_i(upd_i[lane]),
        .upd_o(merged)
    );

    // Updates of the arriving set wait in the deep queue
    always_comb begin
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        near_push[port] = merged[port];
        arriving_push[port] = merged[port];
        near_push[port].valid = merged[port].valid && merged[port].slot != arriving_slot_i;
        arriving_push[port].valid = merged[port].valid && merged[port].slot == arriving_slot_i;
      end
    end

    dsn_store_queue #(
        .CFG  (CFG),
        .DEPTH(NEAR_DEPTH),
        .upd_t(upd_t)
    ) u_near_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_i(near_push),
        .ready_o(near_ready),
        .pop_o(near_pop),
        .slot_busy_o(near_busy[lane]),
        .level_o(near_level[lane])
    );

    dsn_store_queue #(
        .CFG  (CFG),
        .DEPTH(ARRIVING_DEPTH),
        .upd_t(upd_t)
    ) u_arriving_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_i(arriving_push),
        .ready_o(arriving_ready),
        .pop_o(arriving_pop),
        .slot_busy_o(arriving_busy[lane]),
        .level_o(arriving_level[lane])
    );

    assign lane_ready_o[lane] = near_ready && arriving_ready;

    always_comb begin
      for (int unsigned entry = 0; entry < GROUPS; entry++) begin
        col_state[entry] = (entry * LANES + lane < BLOCK_SIZE)
            ? col_load_i.state[entry*LANES+lane] : '0;
      end
    end

    dsn_store_lane #(
        .CFG  (CFG),
        .upd_t(upd_t)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .own_i(own_i[lane]),
        .fail_i(fail_i[lane]),
        .near_i(near_pop),
        .arriving_i(arriving_pop),
        .row_i(row_upd[lane]),
        .col_valid_i(col_valid_i),
        .col_slot_i(col_slot_i),
        .col_state_i(col_state),
        .clear_valid_i(clear_valid_i),
        .clear_slot_i(clear_slot_i),
        .read_slot_i(read_slot_i),
        .read_entry_i(read_entry_i),
        .read_state_o(read_state_o[lane]),
        .nonzero_o(lane_nonzero[lane]),
        .active_o(lane_active[lane])
    );
  end

  // Flags
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned entry = 0; entry < GROUPS; entry++) begin
        group_nonzero_o[slot][entry] = 1'b0;
        group_active_o[slot][entry]  = 1'b0;
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          group_nonzero_o[slot][entry] |= lane_nonzero[lane][slot][entry];
          group_active_o[slot][entry] |= lane_active[lane][slot][entry];
          comp_nonzero_o[slot][entry*LANES+lane] = lane_nonzero[lane][slot][entry];
        end
      end
    end
  end

  logic [SLOTS-1:0] busy_any;
  logic             queued_any;

  always_comb begin
    busy_any   = '0;
    queued_any = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      busy_any |= near_busy[lane] | arriving_busy[lane];
      queued_any |= (near_level[lane] != '0) || (arriving_level[lane] != '0);
    end
  end

  // Flags and busy bits are read straight from the flops, so a set is free in the cycle
  // after its last update is written
  assign slot_busy_o    = busy_any;
  assign queues_empty_o = !queued_any;

  // Peak queue levels, read by the testbench
  logic [    NEAR_LEVEL_W-1:0] near_peak_q  /*verilator public_flat_rd*/;
  logic [ARRIVING_LEVEL_W-1:0] arriving_peak_q  /*verilator public_flat_rd*/;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_peak_q     <= '0;
      arriving_peak_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (near_level[lane] > near_peak_q) near_peak_q <= near_level[lane];
        if (arriving_level[lane] > arriving_peak_q) arriving_peak_q <= arriving_level[lane];
      end
    end
  end

`ifndef SYNTHESIS
  function automatic int unsigned rows_in_lane(row_syn_t [ARRIVAL_ROWS-1:0] rows,
                                               logic [LANE_W-1:0] lane);
    int unsigned count;
    count = 0;
    for (int unsigned index = 0; index < ARRIVAL_ROWS; index++) begin
      if (rows[index].valid && rows[index].row[LANE_W-1:0] == lane) count++;
    end
    return count;
  endfunction

  logic assert_rows_fit;
  always_comb begin
    assert_rows_fit = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (rows_in_lane(row_syn_i, LANE_W'(lane)) > 2) assert_rows_fit = 1'b0;
    end
  end

  rows_fit_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_rows_fit);

  // Updates are offered only where the lane was ready in this cycle or one of the two before
  logic [LANES-1:0] assert_ready_1_q;
  logic [LANES-1:0] assert_ready_2_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assert_ready_1_q <= '0;
      assert_ready_2_q <= '0;
    end else begin
      assert_ready_1_q <= lane_ready_o;
      assert_ready_2_q <= assert_ready_1_q;
    end
  end

  logic assert_upd_ready;
  always_comb begin
    assert_upd_ready = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        if (upd_i[lane][port].valid && !lane_ready_o[lane] && !assert_ready_1_q[lane]
            && !assert_ready_2_q[lane]) begin
          assert_upd_ready = 1'b0;
        end
      end
    end
  end

  upd_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_upd_ready);

  col_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid_i |-> col_slot_i < SLOT_W'(SLOTS));

  // A queued update of a cleared slot would land in the new block
  clear_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_valid_i |-> !slot_busy_o[clear_slot_i]);
`endif

endmodule
