// Forwarding database
//
// The table is 512 sets of four ways, one single-port RAM per way. Lookups with learn,
// software commands and the scrub walker share one in-order pipeline: issue a set read, wait
// for the registered read data, compare the four ways, then write back and respond. A read
// whose set has a write still in flight waits at issue, so operations on one set never overlap.
// An aging pass of the walker clears the age bit of each live dynamic way, or removes the way
// when the bit was already clear, and a learn sets the bit again.
module lrs_fdb
  import lrs_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                req_valid_i,
    output logic                req_ready_o,
    input  fdb_req_t            req_i,
    output logic                rsp_valid_o,
    output fdb_rsp_t            rsp_o,
    input  logic                cpu_valid_i,
    output logic                cpu_ready_o,
    input  fdb_cpu_req_t        cpu_req_i,
    output logic                cpu_done_o,
    output fdb_cpu_rsp_t        cpu_rsp_o,
    input  logic                flush_valid_i,
    input  port_mask_t          flush_mask_i,
    input  logic                tick_us_i,
    input  logic         [19:0] age_period_i,
    output port_epochs_t        epochs_o,
    output logic                learn_full_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned RamW = 64;
  localparam int unsigned GroupBit = 40;

  typedef enum logic [1:0] {
    OP_REQ  = 2'd0,
    OP_CPU  = 2'd1,
    OP_WALK = 2'd2
  } op_kind_e;

  typedef struct packed {
    op_kind_e  kind;
    fdb_set_t  set;
    logic      may_write;
    logic      respond;
    logic      lookup;
    logic      learn;
    logic      takes_snapshot;
    logic      uses_snapshot;
    logic      last_set;
    logic      age;
    mac_addr_t da;
    mac_addr_t key;
    port_id_t  port;
    fdb_cmd_e  cmd;
    logic      is_static;
  } op_t;

  typedef logic [FdbWays-1:0] way_mask_t;

  function automatic logic epoch_current(port_id_t port, epoch_t epoch, port_epochs_t epochs,
                                         port_mask_t dead);
    logic current;
    current = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (port == port_id_t'(p) && !dead[p] && epoch == epochs[p]) begin
        current = 1'b1;
      end
    end
    return current;
  endfunction

  function automatic epoch_t port_epoch(port_epochs_t epochs, port_id_t port);
    epoch_t epoch;
    epoch = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (port == port_id_t'(p)) begin
        epoch = epochs[p];
      end
    end
    return epoch;
  endfunction

  // Ports outside the switch read as dead, so no entry can be live for them.
  function automatic logic port_dead(port_mask_t dead, port_id_t port);
    logic result;
    result = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      if (port == port_id_t'(p)) begin
        result = dead[p];
      end
    end
    return result;
  endfunction

  // epochs and walker
  port_epochs_t epochs;
  port_mask_t dead;
  logic scrub_needed;
  logic pass_start, pass_end;
  logic init_busy, walk_want, walk_urgent, walk_last, walk_aging;
  fdb_set_t walk_set;

  // issue
  logic req_full_q, req_second_q, req_two_q;
  mac_addr_t req_da_q, req_sa_q;
  port_id_t req_src_q;
  logic req_lookup_q, req_learn_q;
  fdb_set_t req_first_set_q, req_second_set_q;
  logic cpu_full_q;
  fdb_cpu_req_t cpu_q;
  fdb_set_t cpu_set_q;
  logic cpu_first_q;
  op_t req_op, cpu_op, walk_op, issue_op;
  logic ram_free, locked;
  logic req_can, cpu_can, walk_can;
  logic grant_req, grant_cpu, grant_walk, issue;
  logic req_leaving;
  logic req_accept, cpu_accept;
  fdb_set_t in_da_set, in_sa_set;
  logic in_learn;

  // pipeline
  logic s1_valid_q, s2_valid_q;
  op_t s1_op_q, s2_op_q;
  port_epochs_t snap_epochs_q;
  port_mask_t   snap_dead_q;

  // RAM
  logic [FdbWays-1:0] ram_req, ram_we;
  fdb_set_t ram_addr;
  logic [FdbWays-1:0][RamW-1:0] ram_wdata;
  logic [FdbWays-1:0][RamW-1:0] ram_rdata;

  // compare
  fdb_entry_t [FdbWays-1:0] row;
  port_epochs_t cmp_epochs;
  port_mask_t cmp_dead;
  way_mask_t live, da_match, key_match, free, stale, free_pick, hit, target;
  way_mask_t aged, expired;
  fdb_entry_t [FdbWays-1:0] aged_row;
  fdb_entry_t key_entry, new_entry;
  port_id_t hit_port;
  epoch_t src_epoch;
  logic src_dead;
  way_mask_t write_mask;
  fdb_entry_t write_entry;
  fdb_entry_t [FdbWays-1:0] write_row;
  logic full;
  fdb_cpu_rsp_t cpu_rsp;

  // write back and respond
  way_mask_t s3_we_q;
  fdb_set_t s3_set_q;
  fdb_entry_t [FdbWays-1:0] s3_wdata_q;
  logic s3_pass_end_q;
  logic s3_rsp_valid_q, s3_cpu_done_q, s3_full_q;
  fdb_rsp_t s3_rsp_q;
  fdb_cpu_rsp_t s3_cpu_rsp_q;

  lrs_fdb_epochs u_epochs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_valid_i (flush_valid_i),
      .flush_mask_i  (flush_mask_i),
      .pass_start_i  (pass_start),
      .pass_end_i    (pass_end),
      .epochs_o      (epochs),
      .dead_o        (dead),
      .scrub_needed_o(scrub_needed)
  );

  lrs_fdb_walker u_walker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .scrub_needed_i(scrub_needed),
      .tick_us_i     (tick_us_i),
      .age_period_i  (age_period_i),
      .issue_i       (grant_walk),
      .pass_end_i    (pass_end),
      .init_busy_o   (init_busy),
      .want_o        (walk_want),
      .urgent_o      (walk_urgent),
      .set_o         (walk_set),
      .last_o        (walk_last),
      .aging_o       (walk_aging),
      .pass_start_o  (pass_start)
  );

  assign epochs_o = epochs;
  assign pass_end = s3_pass_end_q;

  // request and command registers
  assign req_ready_o = !init_busy && (!req_full_q || req_leaving);
  assign cpu_ready_o = !init_busy && (!cpu_full_q || grant_cpu);
  assign req_accept = req_valid_i && req_ready_o;
  assign cpu_accept = cpu_valid_i && cpu_ready_o;

  assign in_da_set = fdb_hash(req_i.da);
  assign in_sa_set = fdb_hash(req_i.sa);
  assign in_learn = req_i.learn && !req_i.sa[GroupBit];

  // request split
  // A learn from a group address is dropped here. When the source and destination sets
  // differ, the lookup goes first and the learn follows as a second pipeline operation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_full_q <= 1'b0;
      req_second_q <= 1'b0;
      req_two_q <= 1'b0;
      req_da_q <= '0;
      req_sa_q <= '0;
      req_src_q <= '0;
      req_lookup_q <= 1'b0;
      req_learn_q <= 1'b0;
      req_first_set_q <= '0;
      req_second_set_q <= '0;
    end else begin
      if (grant_req && !req_leaving) begin
        req_second_q <= 1'b1;
      end
      if (req_leaving) begin
        req_full_q <= 1'b0;
      end
      if (req_accept) begin
        req_full_q <= 1'b1;
        req_second_q <= 1'b0;
        req_da_q <= req_i.da;
        req_sa_q <= req_i.sa;
        req_src_q <= req_i.src;
        req_lookup_q <= req_i.lookup;
        req_learn_q <= in_learn;
        req_two_q <= in_learn && req_i.lookup && (in_da_set != in_sa_set);
        req_first_set_q <= (in_learn && !req_i.lookup) ? in_sa_set : in_da_set;
        req_second_set_q <= in_sa_set;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpu_full_q <= 1'b0;
      cpu_q <= '0;
      cpu_set_q <= '0;
    end else begin
      if (grant_cpu) begin
        cpu_full_q <= 1'b0;
      end
      if (cpu_accept) begin
        cpu_full_q <= 1'b1;
        cpu_q <= cpu_req_i;
        cpu_set_q <= fdb_hash(cpu_req_i.mac);
      end
    end
  end

  // issue

  always_comb begin
    req_op = '0;
    req_op.kind = OP_REQ;
    req_op.da = req_da_q;
    req_op.key = req_sa_q;
    req_op.port = req_src_q;
    if (req_second_q) begin
      req_op.set = req_second_set_q;
      req_op.may_write = 1'b1;
      req_op.learn = 1'b1;
      req_op.uses_snapshot = 1'b1;
    end else begin
      req_op.set = req_first_set_q;
      req_op.may_write = req_learn_q && !req_two_q;
      req_op.respond = 1'b1;
      req_op.lookup = req_lookup_q;
      req_op.learn = req_learn_q && !req_two_q;
      req_op.takes_snapshot = req_two_q;
    end

    cpu_op = '0;
    cpu_op.kind = OP_CPU;
    cpu_op.set = cpu_set_q;
    cpu_op.may_write = (cpu_q.cmd != FDB_CMD_READ);
    cpu_op.key = cpu_q.mac;
    cpu_op.port = cpu_q.port;
    cpu_op.cmd = cpu_q.cmd;
    cpu_op.is_static = cpu_q.is_static;

    walk_op = '0;
    walk_op.kind = OP_WALK;
    walk_op.set = walk_set;
    walk_op.may_write = 1'b1;
    walk_op.last_set = walk_last;
    walk_op.age = walk_aging;
  end

  // same-set stall
  // Only operations that may write block a later read of their set. The write itself is in
  // stage 3, which also takes the RAM, so stages 1 and 2 are all that need a compare.
  logic s1_blocks, s2_blocks;

  assign s1_blocks = s1_valid_q && s1_op_q.may_write;
  assign s2_blocks = s2_valid_q && s2_op_q.may_write;

  function automatic logic set_busy(fdb_set_t set, logic blocks_1, fdb_set_t set_1, logic blocks_2,
                                    fdb_set_t set_2);
    return (blocks_1 && set_1 == set) || (blocks_2 && set_2 == set);
  endfunction

  assign ram_free = !init_busy && (s3_we_q == '0);
  assign locked = req_full_q && req_second_q;
  assign req_can = req_full_q && !set_busy(
      req_op.set, s1_blocks, s1_op_q.set, s2_blocks, s2_op_q.set
  );
  assign cpu_can = cpu_full_q && !set_busy(
      cpu_op.set, s1_blocks, s1_op_q.set, s2_blocks, s2_op_q.set
  );
  assign walk_can = walk_want && !set_busy(
      walk_op.set, s1_blocks, s1_op_q.set, s2_blocks, s2_op_q.set
  );

  // arbitration
  // The second half of a split request goes before anything else, so no other operation can
  // slip between the lookup and the learn that share one epoch snapshot. When the request and
  // command ports both can go, the one not served last wins. The walker takes idle slots, and
  // one forced slot after a run of lost ones.
  always_comb begin
    grant_req  = 1'b0;
    grant_cpu  = 1'b0;
    grant_walk = 1'b0;
    if (ram_free) begin
      if (locked) begin
        grant_req = req_can;
      end else if (walk_urgent && walk_can) begin
        grant_walk = 1'b1;
      end else if (req_can && cpu_can) begin
        grant_cpu = cpu_first_q;
        grant_req = !cpu_first_q;
      end else if (req_can) begin
        grant_req = 1'b1;
      end else if (cpu_can) begin
        grant_cpu = 1'b1;
      end else begin
        grant_walk = walk_can;
      end
    end
  end

  assign issue = grant_req || grant_cpu || grant_walk;
  assign req_leaving = grant_req && (req_second_q || !req_two_q);

  always_comb begin
    issue_op = walk_op;
    if (grant_req) begin
      issue_op = req_op;
    end else if (grant_cpu) begin
      issue_op = cpu_op;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpu_first_q <= 1'b0;
    end else if (grant_cpu) begin
      cpu_first_q <= 1'b0;
    end else if (grant_req && !req_second_q) begin
      cpu_first_q <= 1'b1;
    end
  end

  // RAM ports

  // The reset clear owns every way, a write back owns its ways, and an issued read all four.
  always_comb begin
    ram_addr = issue_op.set;
    for (int w = 0; w < FdbWays; w++) begin
      ram_wdata[w] = RamW'(s3_wdata_q[w]);
    end
    ram_req = issue ? '1 : '0;
    ram_we  = '0;
    if (init_busy) begin
      ram_addr = walk_set;
      ram_wdata = '0;
      ram_req = '1;
      ram_we = '1;
    end else if (s3_we_q != '0) begin
      ram_addr = s3_set_q;
      ram_req  = s3_we_q;
      ram_we   = s3_we_q;
    end
  end

  for (genvar w = 0; w < FdbWays; w++) begin : g_way
    lrs_ram_sp #(
        .Depth(FdbSets),
        .Width(RamW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[w]),
        .we_i   (ram_we[w]),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata[w]),
        .rdata_o(ram_rdata[w])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s1_op_q <= '0;
      s2_op_q <= '0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s1_op_q <= issue_op;
      s2_op_q <= s1_op_q;
    end
  end

  // compare

  // epoch snapshot
  // A split request judges both of its sets by the epochs seen at its lookup, and the
  // response reports them. A learn that crosses a flush therefore writes an epoch that is
  // already dead, which the scrub removes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_epochs_q <= '0;
      snap_dead_q   <= '0;
    end else if (s2_valid_q && s2_op_q.takes_snapshot) begin
      snap_epochs_q <= epochs;
      snap_dead_q   <= dead;
    end
  end

  assign cmp_epochs = s2_op_q.uses_snapshot ? snap_epochs_q : epochs;
  assign cmp_dead   = s2_op_q.uses_snapshot ? snap_dead_q : dead;

  always_comb begin
    for (int w = 0; w < FdbWays; w++) begin
      row[w] = fdb_entry_t'(ram_rdata[w][FdbEntryW-1:0]);
      live[w] = row[w].valid &&
          (row[w].is_static || epoch_current(row[w].port, row[w].epoch, cmp_epochs, cmp_dead));
      da_match[w] = row[w].valid && (row[w].mac == s2_op_q.da);
      key_match[w] = row[w].valid && (row[w].mac == s2_op_q.key);
      free[w] = !live[w];
      stale[w] = row[w].valid && !live[w];
      aged[w] = live[w] && !row[w].is_static && row[w].age;
      expired[w] = live[w] && !row[w].is_static && !row[w].age;
      aged_row[w] = row[w];
      aged_row[w].age = 1'b0;
    end
    hit = da_match & live;
    free_pick = free & ~(free - 1'b1);
    target = (key_match != '0) ? key_match : free_pick;

    key_entry = '0;
    hit_port = '0;
    for (int w = 0; w < FdbWays; w++) begin
      if (key_match[w]) begin
        key_entry = key_entry | row[w];
      end
      if (hit[w]) begin
        hit_port = hit_port | row[w].port;
      end
    end

    src_epoch = port_epoch(cmp_epochs, s2_op_q.port);
    src_dead = port_dead(cmp_dead, s2_op_q.port);
    new_entry = '0;
    new_entry.valid = 1'b1;
    new_entry.is_static = (s2_op_q.kind == OP_CPU) && s2_op_q.is_static;
    new_entry.age = 1'b1;
    new_entry.epoch = src_epoch;
    new_entry.port = s2_op_q.port;
    new_entry.mac = s2_op_q.key;
  end

  // decision
  always_comb begin
    write_mask = '0;
    write_entry = new_entry;
    full = 1'b0;
    cpu_rsp = '0;
    cpu_rsp.res = FDB_RES_NOT_FOUND;

    unique case (s2_op_q.kind)
      OP_REQ: begin
        // A port in the all-dead state refuses learns without counting them as full.
        if (s2_op_q.learn && !src_dead) begin
          if (key_match != '0) begin
            if (!key_entry.is_static && key_entry != new_entry) begin
              write_mask = key_match;
            end
          end else if (free != '0) begin
            write_mask = free_pick;
          end else begin
            full = 1'b1;
          end
        end
      end

      OP_CPU: begin
        unique case (s2_op_q.cmd)
          FDB_CMD_READ: begin
            if ((key_match & live) != '0) begin
              cpu_rsp.res   = FDB_RES_OK;
              cpu_rsp.entry = key_entry;
            end
          end
          FDB_CMD_ADD: begin
            cpu_rsp.res = FDB_RES_FULL;
            if ((s2_op_q.is_static || !src_dead) && target != '0) begin
              write_mask = target;
              cpu_rsp.res = FDB_RES_OK;
              cpu_rsp.entry = new_entry;
            end
          end
          FDB_CMD_DELETE: begin
            write_mask  = key_match;
            write_entry = '0;
            if ((key_match & live) != '0) begin
              cpu_rsp.res   = FDB_RES_OK;
              cpu_rsp.entry = key_entry;
            end
          end
          default: begin
            cpu_rsp.res = FDB_RES_NOT_FOUND;
          end
        endcase
      end

      // scrub and aging
      OP_WALK: begin
        write_mask  = s2_op_q.age ? (stale | aged | expired) : stale;
        write_entry = '0;
      end

      default: begin
        write_mask = '0;
      end
    endcase

    if (!s2_valid_q) begin
      write_mask = '0;
      full = 1'b0;
    end

    // Each way has its own macro, so an aging write can clear the age bit in some ways and
    // remove others in the same cycle.
    for (int w = 0; w < FdbWays; w++) begin
      write_row[w] = write_entry;
      if (s2_op_q.kind == OP_WALK && s2_op_q.age && aged[w]) begin
        write_row[w] = aged_row[w];
      end
    end
  end

  // write back and respond

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_we_q <= '0;
      s3_set_q <= '0;
      s3_wdata_q <= '0;
      s3_pass_end_q <= 1'b0;
      s3_rsp_valid_q <= 1'b0;
      s3_rsp_q <= '0;
      s3_cpu_done_q <= 1'b0;
      s3_cpu_rsp_q <= '0;
      s3_full_q <= 1'b0;
    end else begin
      s3_we_q <= write_mask;
      s3_set_q <= s2_op_q.set;
      s3_wdata_q <= write_row;
      s3_pass_end_q <= s2_valid_q && (s2_op_q.kind == OP_WALK) && s2_op_q.last_set;
      s3_rsp_valid_q <= s2_valid_q && (s2_op_q.kind == OP_REQ) && s2_op_q.respond;
      s3_rsp_q.hit <= s2_op_q.lookup && (hit != '0);
      s3_rsp_q.port <= hit_port;
      s3_rsp_q.epochs <= cmp_epochs;
      s3_cpu_done_q <= s2_valid_q && (s2_op_q.kind == OP_CPU);
      s3_cpu_rsp_q <= cpu_rsp;
      s3_full_q <= full;
    end
  end

  assign rsp_valid_o = s3_rsp_valid_q;
  assign rsp_o = s3_rsp_q;
  assign cpu_done_o = s3_cpu_done_q;
  assign cpu_rsp_o = s3_cpu_rsp_q;
  assign learn_full_o = s3_full_q;

  // assertions

`ifndef SYNTHESIS
  localparam int unsigned FlushBound = 16;

  logic s3_may_write_q, s3_walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_may_write_q <= 1'b0;
      s3_walk_q <= 1'b0;
    end else begin
      s3_may_write_q <= s2_valid_q && s2_op_q.may_write;
      s3_walk_q <= s2_valid_q && (s2_op_q.kind == OP_WALK);
    end
  end

  // interface
  `LRS_ASSERT(a_req_stable, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i), clk_i,
              rst_ni)
  `LRS_ASSERT(a_cpu_stable, cpu_valid_i && !cpu_ready_o |=> cpu_valid_i && $stable(cpu_req_i),
              clk_i, rst_ni)
  `LRS_ASSERT(a_req_src, req_valid_i |-> req_i.src < PortIdW'(NumPorts), clk_i, rst_ni)
  // Read and delete work by address alone and carry whatever port software left in the entry.
  `LRS_ASSERT(a_cpu_port,
              cpu_valid_i && cpu_req_i.cmd == FDB_CMD_ADD |-> cpu_req_i.port < PortIdW'(NumPorts),
              clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(a_rsp_valid_known, rsp_valid_o, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(a_cpu_done_known, cpu_done_o, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(a_ready_known, {req_ready_o, cpu_ready_o, learn_full_o}, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(a_rsp_known, rsp_valid_o ? rsp_o : '0, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(a_cpu_rsp_known, cpu_done_o ? cpu_rsp_o : '0, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(a_epochs_known, epochs_o, clk_i, rst_ni)
  `LRS_ASSERT(a_clear_alone, init_busy |-> !s1_valid_q && !s2_valid_q && s3_we_q == '0, clk_i,
              rst_ni)

  // same-set stall
  `LRS_ASSERT(a_set_s2_s1,
              !(s1_valid_q && s2_valid_q && s2_op_q.may_write && s1_op_q.set == s2_op_q.set),
              clk_i, rst_ni)
  `LRS_ASSERT(a_set_s3_s1, !(s1_valid_q && s3_may_write_q && s1_op_q.set == s3_set_q), clk_i,
              rst_ni)
  `LRS_ASSERT(a_set_s3_s2, !(s2_valid_q && s3_may_write_q && s2_op_q.set == s3_set_q), clk_i,
              rst_ni)
  `LRS_ASSERT(a_write_owns_ram, (s3_we_q != '0) |-> !issue, clk_i, rst_ni)
  `LRS_ASSERT(a_write_allowed, (s3_we_q != '0) |-> s3_may_write_q, clk_i, rst_ni)
  `LRS_ASSERT(a_one_grant, $onehot0({grant_req, grant_cpu, grant_walk}), clk_i, rst_ni)

  // one-hot way update
  `LRS_ASSERT(a_one_way, (s3_we_q != '0) && !s3_walk_q |-> $onehot(s3_we_q), clk_i, rst_ni)

  // one way per address
  // Checked on the row as it will be after this operation's write.
  for (genvar w = 0; w < FdbWays; w++) begin : g_unique
    for (genvar v = w + 1; v < FdbWays; v++) begin : g_pair
      logic valid_w, valid_v;
      mac_addr_t mac_w, mac_v;
      assign valid_w = write_mask[w] ? write_row[w].valid : row[w].valid;
      assign valid_v = write_mask[v] ? write_row[v].valid : row[v].valid;
      assign mac_w   = write_mask[w] ? write_row[w].mac : row[w].mac;
      assign mac_v   = write_mask[v] ? write_row[v].mac : row[v].mac;
      `LRS_ASSERT(a_unique, s2_valid_q |-> !(valid_w && valid_v && mac_w == mac_v), clk_i, rst_ni)
    end
  end

  // walker writes
  // A pass only removes dead ways and, when aging, clears the age bit or removes live dynamic
  // ways. Static entries are never touched.
  for (genvar w = 0; w < FdbWays; w++) begin : g_walk
    `LRS_ASSERT(a_walk_dynamic_only,
                s2_valid_q && s2_op_q.kind == OP_WALK && write_mask[w] |->
                    row[w].valid && !row[w].is_static &&
                    (write_row[w] == '0 || (s2_op_q.age && write_row[w] == aged_row[w])),
                clk_i, rst_ni)
  end

  // responses in order
  // The pipeline is in order, so we only check that every response and completion has a
  // request behind it and that none is lost.
  int unsigned req_open, cpu_open;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_open <= 0;
      cpu_open <= 0;
    end else begin
      req_open <= req_open + (req_accept ? 1 : 0) - (rsp_valid_o ? 1 : 0);
      cpu_open <= cpu_open + (cpu_accept ? 1 : 0) - (cpu_done_o ? 1 : 0);
    end
  end
  `LRS_ASSERT(a_rsp_has_req, rsp_valid_o |-> req_open != 0, clk_i, rst_ni)
  `LRS_ASSERT(a_done_has_cmd, cpu_done_o |-> cpu_open != 0, clk_i, rst_ni)
  `LRS_ASSERT(a_req_open_bounded, req_open <= 4, clk_i, rst_ni)
  `LRS_ASSERT(a_cpu_open_bounded, cpu_open <= 4, clk_i, rst_ni)
  `LRS_ASSERT(a_one_completion, !(rsp_valid_o && cpu_done_o), clk_i, rst_ni)

  // flush effective
  // Every entry of a flushed port with the epoch it had at the flush must read as dead for
  // compares 16 cycles later, whatever further flushes came in between.
  for (genvar p = 0; p < NumPorts; p++) begin : g_flush
    property p_flush_effective;
      epoch_t old;
      (flush_valid_i && flush_mask_i[p],
      old = epochs[p]
      ) |-> ##FlushBound(dead[p] || epochs[p] != old);
    endproperty
    a_flush_effective :
    assert property (@(posedge clk_i) disable iff (!rst_ni) p_flush_effective)
    else $error("%m: a_flush_effective failed");
  end
`endif

endmodule
