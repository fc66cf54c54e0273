// Syndrome store of the staircase window: the 32-bit state of every component of five sets.
// Sets sit in slots given out by the scheduler, and a component lives in lane c mod 16, entry
// c div 16. Arrival row states land one cycle after they come in, column loads are written
// directly, crossing updates are registered on the way in and pass through two lane queues (one
// into the arriving set, one for the others) that drain one entry a cycle, and own clears of
// accepted decodes go straight in.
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
    input logic test_mode_i,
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
  localparam int unsigned READY_MARGIN = 2;

  // Arrival rows. They are mapped to their slots on the way in and land one cycle later, and
  // the decode core delays the block completion for the scheduler to match. Rows of a
  // block whose start the scheduler never saw (after a reset, or at lock in mid-block) have no
  // slot and are dropped, because that block is never protected.
  typedef struct packed {
    slot_t                  slot;
    logic                   odd;
    logic [BLOCK_ROW_W-1:0] row;
    logic [STATE_W-1:0]     state;
  } row_t;

  logic [ARRIVAL_ROWS-1:0] row_valid_q;
  row_t [ARRIVAL_ROWS-1:0] row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= '0;
    end else begin
      for (int unsigned index = 0; index < ARRIVAL_ROWS; index++) begin
        row_valid_q[index] <= row_syn_i[index].valid && tag_mapped_i[row_syn_i[index].block];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < ARRIVAL_ROWS; index++) begin
      if (row_syn_i[index].valid) begin
        row_q[index].slot  <= tag_slot_i[row_syn_i[index].block];
        row_q[index].odd   <= row_syn_i[index].block[0];
        row_q[index].row   <= row_syn_i[index].row;
        row_q[index].state <= row_syn_i[index].state;
      end
    end
  end

  // Rows to lanes. A parity word holds 16 consecutive slots, so a lane sees at most one row of
  // each block in a cycle, and two only at a block boundary. Port p of a lane takes the row of
  // the block whose tag has parity p. A slot clear in the landing cycle removes the row, as it
  // would have had the row landed on arrival.
  upd_t [LANES-1:0][1:0] row_upd;

  always_comb begin
    row_upd = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned index = 0; index < ARRIVAL_ROWS; index++) begin
        for (int unsigned port = 0; port < 2; port++) begin
          if (row_valid_q[index] && row_q[index].row[LANE_W-1:0] == LANE_W'(lane)
              && row_q[index].odd == 1'(port)) begin
            row_upd[lane][port].valid |= 1'b1;
            row_upd[lane][port].slot |= row_q[index].slot;
            row_upd[lane][port].entry |= row_q[index].row[BLOCK_ROW_W-1:LANE_W];
            row_upd[lane][port].value |= row_q[index].state;
          end
        end
      end
      for (int unsigned port = 0; port < 2; port++) begin
        if (clear_valid_i && clear_slot_i == row_upd[lane][port].slot) begin
          row_upd[lane][port].valid = 1'b0;
        end
      end
    end
  end

  // Input register of the crossing updates. They are merged and queued a cycle after they
  // come in, so the queues keep room for one more cycle of full input behind the ready, and
  // an update held here keeps its slot busy.
  logic  [LANES-1:0][UPD_PORTS-1:0] upd_valid_q;
  upd_t  [LANES-1:0][UPD_PORTS-1:0] upd_q;
  upd_t  [LANES-1:0][UPD_PORTS-1:0] upd_in;
  slot_t                            arriving_slot_q;
  logic  [SLOTS-1:0]                upd_busy;
  logic  [SLOTS-1:0]                upd_busy_q;

  // Slots of the updates taken in, decoded on the way in so that the busy flags leave
  // from registers
  always_comb begin
    upd_busy = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        if (upd_i[lane][port].valid && upd_i[lane][port].slot < slot_t'(SLOTS)) begin
          upd_busy[upd_i[lane][port].slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q     <= '0;
      upd_busy_q      <= '0;
      arriving_slot_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned port = 0; port < UPD_PORTS; port++) begin
          upd_valid_q[lane][port] <= upd_i[lane][port].valid;
        end
      end
      upd_busy_q      <= upd_busy;
      arriving_slot_q <= arriving_slot_i;
    end
  end

  always_ff @(posedge clk) begin
    upd_q <= upd_i;
  end

  always_comb begin
    upd_in = upd_q;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        upd_in[lane][port].valid = upd_valid_q[lane][port];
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
    logic [UPD_PORTS-1:0]              near_offer;
    logic [UPD_PORTS-1:0]              arriving_offer;
    upd_t                              near_pop;
    upd_t                              arriving_pop;
    logic                              near_room;
    logic                              arriving_room;
    logic [   GROUPS-1:0][STATE_W-1:0] col_state;

    dsn_store_merge #(
        .upd_t(upd_t)
    ) u_merge (
        .upd_i(upd_in[lane]),
        .upd_o(merged)
    );

    // Updates of the arriving set wait in the deep queue
    always_comb begin
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        near_push[port] = merged[port];
        arriving_push[port] = merged[port];
        near_push[port].valid = merged[port].valid && merged[port].slot != arriving_slot_q;
        arriving_push[port].valid = merged[port].valid && merged[port].slot == arriving_slot_q;
        near_offer[port] = upd_in[lane][port].valid && upd_in[lane][port].slot != arriving_slot_q;
        arriving_offer[port] = upd_in[lane][port].valid
            && upd_in[lane][port].slot == arriving_slot_q;
      end
    end

    dsn_store_queue #(
        .CFG(CFG),
        .DEPTH(NEAR_DEPTH),
        .MARGIN(READY_MARGIN + 1),
        .upd_t(upd_t)
    ) u_near_queue (
        .clk(clk),
        .rst_n(rst_n),
        .test_mode_i(test_mode_i),
        .push_i(near_push),
        .offer_i(near_offer),
        .room_o(near_room),
        .pop_o(near_pop),
        .slot_busy_o(near_busy[lane]),
        .level_o(near_level[lane])
    );

    dsn_store_queue #(
        .CFG(CFG),
        .DEPTH(ARRIVING_DEPTH),
        .MARGIN(READY_MARGIN + 1),
        .upd_t(upd_t)
    ) u_arriving_queue (
        .clk(clk),
        .rst_n(rst_n),
        .test_mode_i(test_mode_i),
        .push_i(arriving_push),
        .offer_i(arriving_offer),
        .room_o(arriving_room),
        .pop_o(arriving_pop),
        .slot_busy_o(arriving_busy[lane]),
        .level_o(arriving_level[lane])
    );

    // Ready comes straight from a register and promises room for full input in its own cycle
    // and the two after it, so the router may register its pick. The input register adds the
    // third cycle to the queues' margin.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_ready_o[lane] <= 1'b0;
      end else begin
        lane_ready_o[lane] <= near_room && arriving_room;
      end
    end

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
        .test_mode_i(test_mode_i),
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
    busy_any   = upd_busy_q;
    queued_any = upd_valid_q != '0;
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
  // One row per lane and block parity, which the row ports rely on
  logic assert_rows_fit;
  always_comb begin
    assert_rows_fit = 1'b1;
    for (int unsigned index = 0; index < ARRIVAL_ROWS; index++) begin
      for (int unsigned other = index + 1; other < ARRIVAL_ROWS; other++) begin
        if (row_syn_i[index].valid && row_syn_i[other].valid
            && row_syn_i[index].row[LANE_W-1:0] == row_syn_i[other].row[LANE_W-1:0]
            && row_syn_i[index].block[0] == row_syn_i[other].block[0]) begin
          assert_rows_fit = 1'b0;
        end
      end
    end
  end

  rows_fit_a :
  assert property (@(posedge clk) disable iff (!rst_n) assert_rows_fit);

  // Updates come only within the ready margin, and no queue ever drops one
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_checks
    logic offered;
    always_comb begin
      offered = 1'b0;
      for (int unsigned port = 0; port < UPD_PORTS; port++) begin
        offered |= upd_i[lane][port].valid;
      end
    end

    logic [READY_MARGIN-1:0] ready_history;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_history <= '0;
      end else begin
        ready_history <= {ready_history[READY_MARGIN-2:0], lane_ready_o[lane]};
      end
    end

    upd_ready_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        offered |-> lane_ready_o[lane] || ready_history != '0);
  end

  col_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid_i |-> col_slot_i < SLOT_W'(SLOTS));

  // A queued update of a cleared slot would land in the new block
  clear_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_valid_i |-> !slot_busy_o[clear_slot_i]);
`endif

endmodule
