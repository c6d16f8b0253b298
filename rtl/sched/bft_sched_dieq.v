// One die queue of the scheduler.
// Sixteen slots are threaded on four FIFO lists (reads, host programs, GC programs and
// map/journal programs) plus one erase slot; the payload of each slot lives in the channel
// RAM. Every cycle we pick the next thing the die should do (a list head, SUSPEND or RESUME)
// and register it for the channel arbiter, which checks it again against the state of that
// cycle before dispatch. The die stays busy from dispatch until its status comes back.
`include "bft_defs.vh"
`include "bft_sched_defs.vh"

module bft_sched_dieq (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [              15:0] reg_suspend_wait,
    input  wire [              15:0] reg_suspend_limit,
    input  wire [              15:0] reg_starve_limit,
    input  wire [               3:0] reg_urgent_suspends,
    input  wire [               7:0] reg_host_share,
    input  wire [               7:0] reg_map_share,
    input  wire                      mj_urgent,
    input  wire                      mj_wait,
    input  wire                      enq_host,
    input  wire                      enq_valid,
    input  wire [`BFT_SQ_KIND_W-1:0] enq_list,
    input  wire                      enq_urgent,
    output wire [`BFT_SQ_SLOT_W-1:0] enq_slot,
    output wire                      adm_host,
    output wire                      adm_read,
    output wire                      adm_hg,
    output wire                      adm_me,
    output wire                      adm_erase,
    output wire                      dec_ok,
    output wire [`BFT_SQ_KIND_W-1:0] dec_kind,
    output wire [`BFT_SQ_SLOT_W-1:0] dec_slot,
    input  wire                      pick,
    input  wire                      opid_valid,
    input  wire [   `BFT_OPID_W-1:0] opid,
    input  wire                      stat_pending,
    input  wire                      stat_valid,
    input  wire [   `BFT_OPID_W-1:0] stat_opid,
    output wire                      busy,
    output wire                      suspended,
    output wire [               3:0] urgent_suspend_count,
    output wire                      erase_fenced
);

  localparam SLOTS = `BFT_SQ_SLOTS;
  localparam SW = `BFT_SQ_SLOT_W;
  localparam LISTS = 4;
  localparam [1:0] L_READ = 2'd0;
  localparam [1:0] L_HOST = 2'd1;
  localparam [1:0] L_GC = 2'd2;
  localparam [1:0] L_MJ = 2'd3;
  localparam [1:0] PH_NONE = 2'd0;
  localparam [1:0] PH_RUN = 2'd1;
  localparam [1:0] PH_SUSP = 2'd2;
  localparam [1:0] PH_WAIT = 2'd3;

  // slots and lists
  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOTS-1:0] slot_urgent_reg;
  reg [SW-1:0] next_reg[0:SLOTS-1];
  reg [SW-1:0] head_reg[0:LISTS-1];
  reg [SW-1:0] tail_reg[0:LISTS-1];
  reg [4:0] count_reg[0:LISTS-1];
  reg [SW-1:0] alloc_slot_reg;
  reg adm_host_reg;
  reg adm_read_reg;
  reg adm_hg_reg;
  reg adm_me_reg;
  reg adm_erase_reg;

  // erase slot and its read fence
  reg erase_valid_reg;
  reg [SW-1:0] erase_slot_reg;
  reg [4:0] erase_fence_reg;
  reg [4:0] urgent_count_reg;

  // running and suspended operations
  reg run_valid_reg;
  reg run_write_reg;
  reg run_erase_reg;
  reg run_urgent_reg;
  reg [`BFT_OPID_W-1:0] run_opid_reg;
  reg susp_valid_reg;
  reg susp_erase_reg;
  reg susp_urgent_reg;
  reg [`BFT_OPID_W-1:0] susp_opid_reg;
  reg [3:0] urgent_susp_reg;
  reg [15:0] timer_reg;
  reg [1:0] phase_reg;
  reg [7:0] gc_credit_reg;
  reg [7:0] map_credit_reg;

  // registered decision
  reg dec_valid_reg;
  reg [`BFT_SQ_KIND_W-1:0] dec_kind_reg;
  reg [SW-1:0] dec_slot_reg;

  // -------------------------------------------------------------------------
  // Current state summary
  // -------------------------------------------------------------------------
  wire read_ne = count_reg[L_READ] != 5'd0;
  wire host_ne = count_reg[L_HOST] != 5'd0;
  wire gc_ne = count_reg[L_GC] != 5'd0;
  wire mj_ne = count_reg[L_MJ] != 5'd0;
  wire fence = erase_valid_reg && (erase_fence_reg != 5'd0);
  wire erase_ready = erase_valid_reg && !fence;
  wire mj_urgent_head = mj_ne && ((urgent_count_reg != 5'd0) || mj_urgent);
  wire writes_wait = host_ne || gc_ne || mj_ne || erase_valid_reg;
  wire run_write = run_valid_reg && run_write_reg;
  wire idle = !run_valid_reg && !susp_valid_reg;

  reg [1:0] phase_now;
  always @(*) begin
    if (susp_valid_reg) phase_now = PH_SUSP;
    else if (run_write) phase_now = PH_RUN;
    else if (writes_wait) phase_now = PH_WAIT;
    else phase_now = PH_NONE;
  end

  wire same_phase = phase_now == phase_reg;
  wire count_on = (phase_now == PH_SUSP) || (phase_now == PH_WAIT) ||
                  ((phase_now == PH_RUN) && read_ne);
  wire starved = same_phase && (phase_now == PH_WAIT) && (timer_reg >= reg_starve_limit);
  wire wait_over = same_phase && (phase_now == PH_RUN) && read_ne &&
                   (timer_reg >= reg_suspend_wait);
  wire susp_over = same_phase && (phase_now == PH_SUSP) && (timer_reg >= reg_suspend_limit);

  // A program that runs while an urgent map/journal group waits behind it is held to the urgent
  // suspend bound too. Otherwise a steady read stream keeps suspending it and the urgent group
  // waits for many program times.
  wire run_hurry = run_urgent_reg || (mj_urgent_head && !run_erase_reg);
  wire may_suspend = !run_hurry || (urgent_susp_reg < reg_urgent_suspends);

  // -------------------------------------------------------------------------
  // Program and erase choice with the host, GC and map shares
  // -------------------------------------------------------------------------
  wire gc_turn = gc_ne && ((gc_credit_reg == 8'd0) || !host_ne);
  wire map_turn = mj_ne && ((map_credit_reg == 8'd0) || !host_ne);

  reg write_valid;
  reg [`BFT_SQ_KIND_W-1:0] write_kind;
  always @(*) begin
    write_valid = 1'b1;
    if (erase_ready) write_kind = `BFT_SQ_ERASE;
    else if (gc_turn) write_kind = `BFT_SQ_GC;
    else if (map_turn) write_kind = `BFT_SQ_MJ;
    else if (host_ne) write_kind = `BFT_SQ_HOST;
    else begin
      write_valid = 1'b0;
      write_kind  = `BFT_SQ_HOST;
    end
  end

  // -------------------------------------------------------------------------
  // Next action of the die
  // -------------------------------------------------------------------------
  reg                      act_valid;
  reg [`BFT_SQ_KIND_W-1:0] act_kind;
  always @(*) begin
    act_valid = 1'b0;
    act_kind  = `BFT_SQ_READ;
    if (idle) begin
      if (mj_urgent_head) begin
        act_valid = 1'b1;
        act_kind  = `BFT_SQ_MJ;
      end else if (starved && write_valid) begin
        act_valid = 1'b1;
        act_kind  = write_kind;
      end else if (read_ne) begin
        act_valid = 1'b1;
        act_kind  = `BFT_SQ_READ;
      end else if (write_valid) begin
        act_valid = 1'b1;
        act_kind  = write_kind;
      end
    end else if (run_write && !susp_valid_reg) begin
      if ((run_erase_reg && mj_urgent_head) || (wait_over && may_suspend)) begin
        act_valid = 1'b1;
        act_kind  = `BFT_SQ_SUSPEND;
      end
    end else if (susp_valid_reg && !run_valid_reg) begin
      act_valid = 1'b1;
      if (mj_urgent_head && susp_erase_reg) act_kind = `BFT_SQ_MJ;
      else if (susp_over || !read_ne) act_kind = `BFT_SQ_RESUME;
      else act_kind = `BFT_SQ_READ;
    end
  end

  reg [SW-1:0] act_slot;
  always @(*) begin
    case (act_kind)
      `BFT_SQ_READ:  act_slot = head_reg[L_READ];
      `BFT_SQ_HOST:  act_slot = head_reg[L_HOST];
      `BFT_SQ_GC:    act_slot = head_reg[L_GC];
      `BFT_SQ_MJ:    act_slot = head_reg[L_MJ];
      `BFT_SQ_ERASE: act_slot = erase_slot_reg;
      default:       act_slot = {SW{1'b0}};
    endcase
  end

  // Recheck against this cycle's state: a status taken since the decision may have
  // ended the operation that a SUSPEND or RESUME was meant for.
  reg dec_still;
  always @(*) begin
    case (dec_kind_reg)
      `BFT_SQ_READ:    dec_still = !run_valid_reg;
      `BFT_SQ_MJ:      dec_still = !run_valid_reg && (!susp_valid_reg || susp_erase_reg);
      `BFT_SQ_SUSPEND: dec_still = run_write && !susp_valid_reg;
      `BFT_SQ_RESUME:  dec_still = susp_valid_reg && !run_valid_reg;
      default:         dec_still = idle;
    endcase
  end

  assign dec_ok   = dec_valid_reg && !stat_pending && dec_still;
  assign dec_kind = dec_kind_reg;
  assign dec_slot = dec_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_reg <= 1'b0;
      dec_kind_reg  <= `BFT_SQ_READ;
      dec_slot_reg  <= {SW{1'b0}};
    end else begin
      dec_valid_reg <= act_valid && !pick;
      dec_kind_reg  <= act_kind;
      dec_slot_reg  <= act_slot;
    end
  end

  // -------------------------------------------------------------------------
  // List updates
  // -------------------------------------------------------------------------
  wire pick_list = pick && (dec_kind_reg < `BFT_SQ_ERASE);
  wire pick_erase = pick && (dec_kind_reg == `BFT_SQ_ERASE);
  wire pick_suspend = pick && (dec_kind_reg == `BFT_SQ_SUSPEND);
  wire pick_resume = pick && (dec_kind_reg == `BFT_SQ_RESUME);
  wire pick_write = pick_erase || (pick_list && (dec_kind_reg != `BFT_SQ_READ));
  wire pick_read = pick_list && (dec_kind_reg == `BFT_SQ_READ);
  wire enq_erase = enq_valid && (enq_list == `BFT_SQ_ERASE);
  wire [SW-1:0] new_slot = alloc_slot_reg;

  reg [4:0] count_next[0:LISTS-1];
  integer l;
  always @(*) begin
    for (l = 0; l < LISTS; l = l + 1) begin
      count_next[l] = count_reg[l];
      if (enq_valid && enq_list == l[`BFT_SQ_KIND_W-1:0]) count_next[l] = count_next[l] + 5'd1;
      if (pick_list && dec_kind_reg == l[`BFT_SQ_KIND_W-1:0]) count_next[l] = count_next[l] - 5'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (l = 0; l < LISTS; l = l + 1) begin
        count_reg[l] <= 5'd0;
        head_reg[l]  <= {SW{1'b0}};
        tail_reg[l]  <= {SW{1'b0}};
      end
    end else begin
      for (l = 0; l < LISTS; l = l + 1) begin
        count_reg[l] <= count_next[l];
        if (enq_valid && enq_list == l[`BFT_SQ_KIND_W-1:0]) begin
          tail_reg[l] <= new_slot;
          if (count_reg[l] == 5'd0 ||
              (count_reg[l] == 5'd1 && pick_list && dec_kind_reg == l[`BFT_SQ_KIND_W-1:0]))
            head_reg[l] <= new_slot;
          else if (pick_list && dec_kind_reg == l[`BFT_SQ_KIND_W-1:0])
            head_reg[l] <= next_reg[head_reg[l]];
        end else if (pick_list && dec_kind_reg == l[`BFT_SQ_KIND_W-1:0]) begin
          head_reg[l] <= next_reg[head_reg[l]];
        end
      end
    end
  end

  // Link only behind a live tail: the tail of an empty list is stale and its slot may
  // belong to another list by now. Next pointers hold data only and need no reset.
  always @(posedge clk) begin
    if (enq_valid && enq_list < `BFT_SQ_ERASE && count_reg[enq_list[1:0]] != 5'd0)
      next_reg[tail_reg[enq_list[1:0]]] <= new_slot;
  end

  // -------------------------------------------------------------------------
  // Slot allocation and admission
  // -------------------------------------------------------------------------
  reg [SLOTS-1:0] slot_valid_next;
  always @(*) begin
    slot_valid_next = slot_valid_reg;
    if (pick_list || pick_erase) slot_valid_next[dec_slot_reg] = 1'b0;
    if (enq_valid) slot_valid_next[new_slot] = 1'b1;
  end

  reg [SW-1:0] alloc_next;
  reg [4:0]    used_next;
  integer s;
  always @(*) begin
    alloc_next = {SW{1'b0}};
    used_next  = 5'd0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!slot_valid_next[s]) alloc_next = s[SW-1:0];
      used_next = used_next + {4'd0, slot_valid_next[s]};
    end
  end

  wire erase_valid_next = (erase_valid_reg && !pick_erase) || enq_erase;
  wire [4:0] free_next = 5'd16 - used_next;
  wire [4:0] hg_next = count_next[L_HOST] + count_next[L_GC];
  wire me_empty_next = (count_next[L_MJ] == 5'd0) && !erase_valid_next;

  // While a host read may still be admitted, one slot and one read place stay free for
  // it, so a host read that holds a credit is never refused by the die.
  wire host_next = (count_next[L_READ] < `BFT_SQ_READ_MAX) && (free_next != 5'd0);

  // An urgent map/journal group waiting at a slice head for this die gets the next free slot.
  // The host credit is withdrawn only once it is spent or already clear, because bft_cmd_in
  // may have chosen the die on it two cycles ago, and reads and programs of the other sources
  // wait. Otherwise host reads refill every slot a read frees and the group waits for as long
  // as the host keeps the die busy.
  wire host_hold = mj_wait && (!adm_host_reg || enq_host);
  wire host_give = host_next && !host_hold;
  wire [4:0] keep_next = {4'd0, host_give};

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      alloc_slot_reg <= {SW{1'b0}};
      adm_host_reg   <= 1'b0;
      adm_read_reg   <= 1'b0;
      adm_hg_reg     <= 1'b0;
      adm_me_reg     <= 1'b0;
      adm_erase_reg  <= 1'b0;
    end else begin
      slot_valid_reg <= slot_valid_next;
      alloc_slot_reg <= alloc_next;
      adm_host_reg <= host_give;
      adm_read_reg   <= (count_next[L_READ] < `BFT_SQ_READ_MAX - 1) && (free_next > keep_next) &&
                        !mj_wait;
      adm_hg_reg     <= (hg_next < `BFT_SQ_HG_MAX) &&
                        (free_next > keep_next + (me_empty_next ? 5'd1 : 5'd0)) && !mj_wait;
      adm_me_reg <= free_next > keep_next;
      adm_erase_reg <= (free_next > keep_next) && !erase_valid_next;
    end
  end

  always @(posedge clk) begin
    if (enq_valid) slot_urgent_reg[new_slot] <= enq_urgent;
  end

  assign enq_slot  = alloc_slot_reg;
  assign adm_host  = adm_host_reg;
  assign adm_read  = adm_read_reg;
  assign adm_hg    = adm_hg_reg;
  assign adm_me    = adm_me_reg;
  assign adm_erase = adm_erase_reg;

  // -------------------------------------------------------------------------
  // Erase slot, read fence and urgent count
  // -------------------------------------------------------------------------
  wire urgent_out = pick_list && (dec_kind_reg == `BFT_SQ_MJ) && slot_urgent_reg[head_reg[L_MJ]];
  wire urgent_in = enq_valid && (enq_list == `BFT_SQ_MJ) && enq_urgent;

  always @(posedge clk) begin
    if (!rst_n) begin
      erase_valid_reg  <= 1'b0;
      erase_slot_reg   <= {SW{1'b0}};
      erase_fence_reg  <= 5'd0;
      urgent_count_reg <= 5'd0;
    end else begin
      // the fence counts the reads queued ahead of the erase
      if (enq_erase) begin
        erase_valid_reg <= 1'b1;
        erase_slot_reg  <= new_slot;
        erase_fence_reg <= count_next[L_READ];
      end else begin
        if (pick_erase) erase_valid_reg <= 1'b0;
        if (pick_read && erase_fence_reg != 5'd0) erase_fence_reg <= erase_fence_reg - 5'd1;
      end
      if (urgent_in && !urgent_out) urgent_count_reg <= urgent_count_reg + 5'd1;
      else if (urgent_out && !urgent_in) urgent_count_reg <= urgent_count_reg - 5'd1;
    end
  end

  // -------------------------------------------------------------------------
  // Running and suspended operation
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      run_valid_reg   <= 1'b0;
      run_write_reg   <= 1'b0;
      run_erase_reg   <= 1'b0;
      run_urgent_reg  <= 1'b0;
      run_opid_reg    <= {`BFT_OPID_W{1'b0}};
      susp_valid_reg  <= 1'b0;
      susp_erase_reg  <= 1'b0;
      susp_urgent_reg <= 1'b0;
      susp_opid_reg   <= {`BFT_OPID_W{1'b0}};
      urgent_susp_reg <= 4'd0;
    end else begin
      if (pick_read) begin
        run_valid_reg  <= 1'b1;
        run_write_reg  <= 1'b0;
        run_erase_reg  <= 1'b0;
        run_urgent_reg <= 1'b0;
      end else if (pick_write) begin
        run_valid_reg   <= 1'b1;
        run_write_reg   <= 1'b1;
        run_erase_reg   <= pick_erase;
        run_urgent_reg  <= (dec_kind_reg == `BFT_SQ_MJ) && mj_urgent_head;
        urgent_susp_reg <= 4'd0;
      end else if (pick_suspend) begin
        susp_valid_reg  <= 1'b1;
        susp_erase_reg  <= run_erase_reg;
        susp_urgent_reg <= run_urgent_reg;
        susp_opid_reg   <= run_opid_reg;
        run_valid_reg   <= 1'b0;
        if (run_hurry && (urgent_susp_reg < reg_urgent_suspends))
          urgent_susp_reg <= urgent_susp_reg + 4'd1;
      end else if (pick_resume) begin
        run_valid_reg  <= 1'b1;
        run_write_reg  <= 1'b1;
        run_erase_reg  <= susp_erase_reg;
        run_urgent_reg <= susp_urgent_reg;
        run_opid_reg   <= susp_opid_reg;
        susp_valid_reg <= 1'b0;
      end else if (stat_valid) begin
        // a suspended operation can still finish if it completed before the SUSPEND landed
        if (susp_valid_reg && stat_opid == susp_opid_reg) susp_valid_reg <= 1'b0;
        else run_valid_reg <= 1'b0;
      end
      if (opid_valid) run_opid_reg <= opid;
    end
  end

  // -------------------------------------------------------------------------
  // Phase timer and shares
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PH_NONE;
      timer_reg <= 16'd0;
    end else begin
      phase_reg <= phase_now;
      if (!same_phase || !count_on) timer_reg <= 16'd0;
      else if (timer_reg != 16'hFFFF) timer_reg <= timer_reg + 16'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gc_credit_reg  <= 8'd0;
      map_credit_reg <= 8'd0;
    end else if (pick_list) begin
      if (dec_kind_reg == `BFT_SQ_HOST) begin
        if (gc_ne && gc_credit_reg != 8'd0) gc_credit_reg <= gc_credit_reg - 8'd1;
        if (mj_ne && map_credit_reg != 8'd0) map_credit_reg <= map_credit_reg - 8'd1;
      end
      if (dec_kind_reg == `BFT_SQ_GC) gc_credit_reg <= reg_host_share;
      if (dec_kind_reg == `BFT_SQ_MJ && !mj_urgent_head) map_credit_reg <= reg_map_share;
    end
  end

  assign busy                 = run_valid_reg;
  assign suspended            = susp_valid_reg;
  assign urgent_suspend_count = urgent_susp_reg;
  assign erase_fenced         = fence;

endmodule
