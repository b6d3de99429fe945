// Tier-2 pending-write buffer, its DRAM writes and the zero fill.
module ldr_t2_wr
  import ldr_pkg::*;
  import ldr_t2_pkg::*;
#(
    parameter int unsigned T2WordsLog2 = T2WordAddrW,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MgrAddrW = ldr_t2_pkg::MgrAddrW,
    /* verilator lint_on VARHIDDEN */
    parameter logic [MgrAddrW-1:0] T2ShareBase = '0,
    parameter int unsigned PwbLeaveSlots = PwbLeaveSlotsFull,
    localparam int unsigned BlockW = T2WordsLog2 - T2BeatW
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                active_i,
    input logic [T2StampW-1:0] now_i,

    ldr_t2push_if.t2 proc_push,
    ldr_t2push_if.t2 wb_push,

    // buffer state for the lookup
    output logic [PwbPlaces-1:0][       BlockW-1:0] block_o,
    output logic [PwbPlaces-1:0][MgrBlockWords-1:0] live_o,

    // written pushes for the snoop, proc_push first
    output logic [1:0]                  snoop_valid_o,
    output logic [1:0][T2WordsLog2-1:0] snoop_word_o,
    output logic [1:0][  PwbPlaceW-1:0] snoop_phys_o,

    // buffered share of a landing beat, data in the next cycle
    input  logic                 ovr_valid_i,
    input  logic [PwbPlaceW-1:0] ovr_phys_i,
    input  logic [  T2BeatW-1:0] ovr_offset_i,
    output logic [ MgrDataW-1:0] ovr_data_o,

    // read side of the manager
    input logic [MgrReadCountW-1:0] rd_outstanding_i,
    input logic                     rd_waiting_i,

    output logic [MgrReadIdW-1:0] m_axi_awid_o,
    output logic [  MgrAddrW-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [  MgrDataW-1:0] m_axi_wdata_o,
    output logic [  MgrStrbW-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [MgrReadIdW-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,

    output logic       filled_o,
    output logic [7:0] fill_progress_o,
    output logic       push_refused_o,
    output logic [1:0] wb_lost_o,
    output logic       late_b_o,
    output logic       write_error_o,
    output logic       stray_o
);

  localparam int unsigned NumSources = 3;
  localparam int unsigned SrcProc = 0;
  localparam int unsigned SrcScrub = 1;
  localparam int unsigned SrcRebuild = 2;
  localparam int unsigned Lanes = MgrBlockWords;
  localparam int unsigned SetRows = PwbRequests;  // rows of each data set
  localparam int unsigned RowW = $clog2(SetRows);
  localparam int unsigned ProcPhys = 2 * PwbProcRequests;
  localparam int unsigned ScrubPhys = 2 * PwbScrubRequests;
  localparam int unsigned RebuildPhys = 2 * PwbRebuildRequests;
  localparam int unsigned WriteCountW = $clog2(MgrMaxWrites + 1);
  localparam int unsigned FillW = T2WordsLog2 - T2BeatW;
  localparam int unsigned FillGapW = $clog2(FillGapCycles);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueW = $clog2(QueueDepth + 1);
  localparam int unsigned AwQueueW = $clog2(PwbPlaces + 1);

  if (ProcPhys + ScrubPhys + RebuildPhys != PwbPlaces || ProcPhys != SetRows) begin : gen_bad_pool
    $error("ldr_t2_wr: pools do not fill the two data sets");
  end

  if (T2WordsLog2 < 12 || T2WordsLog2 > T2WordAddrW) begin : gen_bad_words
    $error("ldr_t2_wr: T2WordsLog2 out of range");
  end

  if (PwbLeaveSlots >= 2 ** (T2StampW - 1)) begin : gen_bad_leave
    $error("ldr_t2_wr: PwbLeaveSlots does not fit the slot stamp");
  end

  // POOLS
  // Each source allocates its physical slots in turn from twice its share of requests, so
  // a slot is reused at least PwbLeaveSlots after it left. A landing beat that points at
  // it from its lookup is launched before then.
  function automatic logic [PwbPlaceW-1:0] pool_base(input int unsigned source);
    return (source == SrcProc) ? '0 :
        (source == SrcScrub) ? PwbPlaceW'(ProcPhys) : PwbPlaceW'(ProcPhys + ScrubPhys);
  endfunction

  function automatic int unsigned pool_size(input int unsigned source);
    return (source == SrcProc) ? ProcPhys : (source == SrcScrub) ? ScrubPhys : RebuildPhys;
  endfunction

  function automatic int unsigned pool_limit(input int unsigned source);
    return (source == SrcProc) ? PwbProcRequests :
        (source == SrcScrub) ? PwbScrubRequests : PwbRebuildRequests;
  endfunction

  // REQUEST TABLE
  logic [ PwbPlaces-1:0]                used_q;
  logic [ PwbPlaces-1:0]                closed_q;
  logic [ PwbPlaces-1:0][   BlockW-1:0] block_q;
  logic [ PwbPlaces-1:0][  T2BeatW-1:0] first_q;
  logic [ PwbPlaces-1:0][  T2BeatW-1:0] last_q;
  logic [ PwbPlaces-1:0][    Lanes-1:0] strobe_q;
  logic [ PwbPlaces-1:0][    Lanes-1:0] live_q;
  logic [ PwbPlaces-1:0][ T2StampW-1:0] open_stamp_q;

  logic [NumSources-1:0]                open_valid_q;
  logic [NumSources-1:0][PwbPlaceW-1:0] open_phys_q;
  logic [NumSources-1:0][PwbPlaceW-1:0] alloc_q;
  logic [NumSources-1:0][          3:0] count_q;

  assign block_o = block_q;
  assign live_o  = live_q;

  // PUSH DECODE
  logic [NumSources-1:0]                  push;  // a push enters the buffer
  logic [NumSources-1:0]                  push_join;
  logic [NumSources-1:0]                  push_written;  // strobe high, data stored
  logic [NumSources-1:0][T2WordsLog2-1:0] push_word;
  logic [NumSources-1:0][   MgrDataW-1:0] push_share;
  logic [NumSources-1:0][      PwbPlaceW-1:0] push_phys;
  logic [NumSources-1:0]                  push_close;  // the push ends its request
  logic [NumSources-1:0]                  room;
  logic [NumSources-1:0][T2WordsLog2-1:0] open_word;
  logic [NumSources-1:0]                  word_follows;

  logic                                   wb_rebuild;
  logic                                   wb_source_ok;
  logic                                   wb_too_old;
  logic                                   wb_dropped;
  logic                                   wb_refused;
  logic                [  T2StampW-1:0] wb_age;

  for (genvar s = 0; s < NumSources; s++) begin : gen_source
    assign open_word[s] = {block_q[open_phys_q[s]], last_q[open_phys_q[s]]};
    assign room[s] = count_q[s] < 4'(pool_limit(s));
  end

  assign push_word[SrcProc] = proc_push.addr[T2WordsLog2-1:0];
  assign push_word[SrcScrub] = wb_push.addr[T2WordsLog2-1:0];
  assign push_word[SrcRebuild] = wb_push.addr[T2WordsLog2-1:0];
  assign push_share[SrcProc] = proc_push.share;
  assign push_share[SrcScrub] = wb_push.share;
  assign push_share[SrcRebuild] = wb_push.share;

  // A processor push joins the open request with the next word of its block, and a scrub
  // write-back the next word of its 4-word block. A rebuild word is a request of its own.
  assign word_follows[SrcProc] = open_valid_q[SrcProc] &
      (push_word[SrcProc] == open_word[SrcProc] + 1'b1);
  assign word_follows[SrcScrub] = open_valid_q[SrcScrub] &
      (push_word[SrcScrub] == open_word[SrcScrub] + 1'b1);
  assign word_follows[SrcRebuild] = 1'b0;

  assign push_join[SrcProc] = word_follows[SrcProc];
  assign push_join[SrcScrub] = word_follows[SrcScrub] & ~wb_rebuild;
  assign push_join[SrcRebuild] = 1'b0;

  assign proc_push.ready = push_join[SrcProc] | room[SrcProc];

  assign wb_rebuild = wb_push.rebuild;
  assign wb_age = now_i - wb_push.stamp;
  assign wb_too_old = wb_push.writeback & (wb_age >= T2StampW'(PwbLeaveSlots));

  // WRITE-BACK DROP CHECK
  // The newest push to a word is the only one whose lane is live, and its stamp follows
  // from its request's open stamp, so one compare per request covers the drop window.
  logic [PwbPlaces-1:0] drop_hit;
  logic [T2BeatW-1:0] wb_offset;
  logic [BlockW-1:0] wb_block;

  assign wb_offset = push_word[SrcScrub][T2BeatW-1:0];
  assign wb_block  = push_word[SrcScrub][T2WordsLog2-1:T2BeatW];

  for (genvar x = 0; x < PwbPlaces; x++) begin : gen_drop
    logic [T2StampW-1:0] lane_stamp;

    assign lane_stamp = open_stamp_q[x] + T2StampW'(wb_offset - first_q[x]);
    assign drop_hit[x] = used_q[x] & live_q[x][wb_offset] & (block_q[x] == wb_block) &
        ((lane_stamp - wb_push.stamp) <= wb_age);
  end

  assign wb_dropped = wb_push.writeback &
      ((|drop_hit) | (push[SrcProc] & (push_word[SrcProc] == push_word[SrcScrub])));

  assign wb_source_ok = wb_rebuild ? room[SrcRebuild] : (push_join[SrcScrub] | room[SrcScrub]);
  assign wb_refused = active_i & wb_push.valid & ~wb_source_ok;
  assign wb_push.ready = wb_source_ok;

  // A rebuild word that is not written takes no request. A scrub word keeps its place in
  // the block with strobes low.
  assign push[SrcProc] = active_i & proc_push.valid & proc_push.ready;
  assign push[SrcScrub] = active_i & wb_push.valid & ~wb_rebuild & wb_source_ok;
  assign push[SrcRebuild] = active_i & wb_push.valid & wb_rebuild & wb_source_ok &
      ~wb_too_old & ~wb_dropped;

  assign push_written[SrcProc] = push[SrcProc];
  assign push_written[SrcScrub] = push[SrcScrub] & ~wb_push.skip & ~wb_too_old & ~wb_dropped;
  assign push_written[SrcRebuild] = push[SrcRebuild];

  for (genvar s = 0; s < NumSources; s++) begin : gen_phys
    assign push_phys[s] = push_join[s] ? open_phys_q[s] : alloc_q[s];
  end

  assign push_close[SrcProc] = push_word[SrcProc][T2BeatW-1:0] == '1;
  assign push_close[SrcScrub] = push_word[SrcScrub][1:0] == '1;
  assign push_close[SrcRebuild] = 1'b1;

  // SNOOP EVENTS
  assign snoop_valid_o[0] = push_written[SrcProc];
  assign snoop_word_o[0] = push_word[SrcProc];
  assign snoop_phys_o[0] = push_phys[SrcProc];
  assign snoop_valid_o[1] = push_written[SrcScrub] | push_written[SrcRebuild];
  assign snoop_word_o[1] = push_word[SrcScrub];
  assign snoop_phys_o[1] = wb_rebuild ? push_phys[SrcRebuild] : push_phys[SrcScrub];

  // LEAVE
  logic [PwbPlaces-1:0]               leave;
  logic [PwbPlaces-1:0][T2StampW-1:0] close_stamp;

  for (genvar x = 0; x < PwbPlaces; x++) begin : gen_leave
    assign close_stamp[x] = open_stamp_q[x] + T2StampW'(last_q[x] - first_q[x]);
    assign leave[x] = active_i & used_q[x] & closed_q[x] &
        ((now_i - close_stamp[x]) == T2StampW'(PwbLeaveSlots));
  end

  logic [NumSources-1:0][3:0] left_count;

  always_comb begin
    left_count = '0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      for (int unsigned x = 0; x < PwbPlaces; x++) begin
        if (leave[x] && x >= 32'(pool_base(s)) && x < 32'(pool_base(s)) + pool_size(s)) begin
          left_count[s] = left_count[s] + 1'b1;
        end
      end
    end
  end

  // REQUEST UPDATE
  logic [NumSources-1:0] close_open;  // the open request closes at the end of this slot
  logic [NumSources-1:0] close_new;  // the request of this slot's push closes with it

  for (genvar s = 0; s < NumSources; s++) begin : gen_close
    assign close_open[s] = active_i & open_valid_q[s] & ~(push[s] & push_join[s]);
    assign close_new[s]  = push[s] & push_close[s];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      used_q <= '0;
      closed_q <= '0;
      live_q <= '0;
      strobe_q <= '0;
      block_q <= '0;
      first_q <= '0;
      last_q <= '0;
      open_stamp_q <= '0;
      open_valid_q <= '0;
      open_phys_q <= '0;
      count_q <= '0;
      for (int unsigned s = 0; s < NumSources; s++) begin
        alloc_q[s] <= pool_base(s);
      end
    end else begin
      // leave
      for (int unsigned x = 0; x < PwbPlaces; x++) begin
        if (leave[x]) begin
          used_q[x] <= 1'b0;
          live_q[x] <= '0;
        end
      end

      // closes of open requests
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (close_open[s]) begin
          closed_q[open_phys_q[s]] <= 1'b1;
          open_valid_q[s] <= 1'b0;
        end
      end

      // newer written pushes take the live lane of their word, and a processor push
      // clears its word in the open scrub request, which is sent after it
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (push_written[s]) begin
          for (int unsigned x = 0; x < PwbPlaces; x++) begin
            if (used_q[x] && block_q[x] == push_word[s][T2WordsLog2-1:T2BeatW]) begin
              live_q[x][push_word[s][T2BeatW-1:0]] <= 1'b0;
              if (s == SrcProc && open_valid_q[SrcScrub] && PwbPlaceW'(x) == open_phys_q[SrcScrub])
              begin
                strobe_q[x][push_word[s][T2BeatW-1:0]] <= 1'b0;
              end
            end
          end
        end
      end

      // pushes
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (push[s]) begin
          if (!push_join[s]) begin
            used_q[alloc_q[s]] <= 1'b1;
            closed_q[alloc_q[s]] <= 1'b0;
            block_q[alloc_q[s]] <= push_word[s][T2WordsLog2-1:T2BeatW];
            first_q[alloc_q[s]] <= push_word[s][T2BeatW-1:0];
            open_stamp_q[alloc_q[s]] <= now_i;
            strobe_q[alloc_q[s]] <= '0;
            live_q[alloc_q[s]] <= '0;
            alloc_q[s] <= (alloc_q[s] == pool_base(s) + PwbPlaceW'(pool_size(s) - 1)) ?
                pool_base(s) : alloc_q[s] + 1'b1;
          end
          last_q[push_phys[s]] <= push_word[s][T2BeatW-1:0];
          if (push_written[s]) begin
            strobe_q[push_phys[s]][push_word[s][T2BeatW-1:0]] <= 1'b1;
            live_q[push_phys[s]][push_word[s][T2BeatW-1:0]]   <= 1'b1;
          end
          if (close_new[s]) begin
            closed_q[push_phys[s]] <= 1'b1;
            open_valid_q[s] <= 1'b0;
          end else begin
            open_valid_q[s] <= 1'b1;
            open_phys_q[s] <= push_phys[s];
          end
        end
      end

      // logical request counts
      for (int unsigned s = 0; s < NumSources; s++) begin
        count_q[s] <= count_q[s] + {3'b000, push[s] & ~push_join[s]} - left_count[s];
      end
    end
  end

  // EVENTS
  assign push_refused_o = active_i & proc_push.valid & ~proc_push.ready;
  assign wb_lost_o[0] = active_i & wb_push.valid & ~wb_rebuild & (wb_refused | wb_too_old);
  assign wb_lost_o[1] = active_i & wb_push.valid & wb_rebuild & (wb_refused | wb_too_old);

  // SEND QUEUE
  // Requests go to the manager in close order. Closes of open requests belong to the
  // previous slot, so they go ahead of this slot's closes.
  logic [   PwbPlaces-1:0][PwbPlaceW-1:0] send_q;
  logic [    AwQueueW-1:0]                send_count_q;
  logic                                   send_pop;
  logic [NumSources*2-1:0]                send_push;
  logic [NumSources*2-1:0][PwbPlaceW-1:0] send_phys;

  for (genvar s = 0; s < NumSources; s++) begin : gen_send
    assign send_push[s] = close_open[s];
    assign send_phys[s] = open_phys_q[s];
    assign send_push[NumSources+s] = close_new[s];
    assign send_phys[NumSources+s] = push_phys[s];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      send_count_q <= '0;
      send_q <= '0;
    end else begin
      logic [AwQueueW-1:0] level;
      level = send_count_q;
      if (send_pop) begin
        for (int unsigned i = 0; i + 1 < PwbPlaces; i++) begin
          send_q[i] <= send_q[i+1];
        end
        level = level - 1'b1;
      end
      for (int unsigned k = 0; k < NumSources * 2; k++) begin
        if (send_push[k]) begin
          send_q[level] <= send_phys[k];
          level = level + 1'b1;
        end
      end
      send_count_q <= level;
    end
  end

  // DATA SETS
  // Set 0 holds processor requests and set 1 write-backs, a bank per word of the block.
  // A landing beat's read has the bank first, pushes wait in a short queue and DRAM write
  // beats take what is left.
  logic [1:0][Lanes-1:0]               bank_read;
  logic [1:0][Lanes-1:0]               bank_write;
  logic [1:0][Lanes-1:0][RowW-1:0]     bank_addr;
  logic [1:0][Lanes-1:0][MgrDataW-1:0] bank_wdata;
  logic [1:0][Lanes-1:0][MgrDataW-1:0] bank_rdata;

  for (genvar set = 0; set < 2; set++) begin : gen_set
    for (genvar b = 0; b < Lanes; b++) begin : gen_bank
      ldr_sram #(
          .Depth(SetRows),
          .Width(MgrDataW)
      ) u_sram (
          .clk_i  (clk_i),
          .en_i   (bank_read[set][b] | bank_write[set][b]),
          .we_i   (bank_write[set][b]),
          .clear_i(1'b0),
          .addr_i (bank_addr[set][b]),
          .wdata_i(bank_wdata[set][b]),
          .rdata_o(bank_rdata[set][b])
      );
    end
  end

  function automatic logic phys_set(input logic [PwbPlaceW-1:0] phys);
    return phys >= PwbPlaceW'(SetRows);
  endfunction

  function automatic logic [RowW-1:0] phys_row(input logic [PwbPlaceW-1:0] phys);
    return phys_set(phys) ? RowW'(phys - PwbPlaceW'(SetRows)) : RowW'(phys);
  endfunction

  // push queues, one per set
  typedef struct packed {
    logic [RowW-1:0]     row;
    logic [T2BeatW-1:0]  bank;
    logic [MgrDataW-1:0] data;
  } bank_write_t;

  bank_write_t [1:0][QueueDepth-1:0] wq_q;
  logic        [1:0][    QueueW-1:0] wq_count_q;
  logic        [1:0]                 wq_in_valid;
  bank_write_t [1:0]                 wq_in;
  logic        [1:0]                 wq_drain;  // head written this cycle
  logic        [1:0]                 wq_bypass;  // new push written directly
  logic        [1:0]                 wq_full_drop;  // a push found its queue full
  logic        [1:0]                 ovr_set_hit;
  logic        [T2BeatW-1:0]         ovr_bank;

  assign wq_in_valid[0] = push_written[SrcProc];
  assign wq_in[0] = '{
          row: phys_row(push_phys[SrcProc]),
          bank: push_word[SrcProc][T2BeatW-1:0],
          data: push_share[SrcProc]
      };
  assign wq_in_valid[1] = push_written[SrcScrub] | push_written[SrcRebuild];
  assign wq_in[1] = '{
          row: phys_row(snoop_phys_o[1]),
          bank: push_word[SrcScrub][T2BeatW-1:0],
          data: push_share[SrcScrub]
      };

  assign ovr_bank = ovr_offset_i;
  for (genvar set = 0; set < 2; set++) begin : gen_ovr_set
    assign ovr_set_hit[set] = ovr_valid_i & (phys_set(ovr_phys_i) == 1'(set));
  end

  // DRAM write beat reads
  logic                 wjob_valid_q;
  logic                 wjob_fill_q;
  logic [    PwbPlaceW-1:0] wjob_phys_q;
  logic [  T2BeatW-1:0] wjob_beat_q;
  logic [  T2BeatW-1:0] wjob_last_q;
  logic                 wread_want;
  logic                 wread_strobe;
  logic                 wread_go;
  logic                 wread_set;
  logic                 wread_pending;

  assign wread_set = phys_set(wjob_phys_q);
  assign wread_strobe = wjob_fill_q | strobe_q[wjob_phys_q][wjob_beat_q];

  always_comb begin
    bank_read  = '0;
    bank_write = '0;
    bank_addr  = '0;
    bank_wdata = '0;
    wq_drain   = '0;
    wq_bypass  = '0;
    wread_go   = 1'b0;

    for (int unsigned set = 0; set < 2; set++) begin
      if (ovr_set_hit[set]) begin
        bank_read[set][ovr_bank] = 1'b1;
        bank_addr[set][ovr_bank] = phys_row(ovr_phys_i);
      end
      if (wq_count_q[set] != 0) begin
        if (!(ovr_set_hit[set] && wq_q[set][0].bank == ovr_bank)) begin
          wq_drain[set] = 1'b1;
          bank_write[set][wq_q[set][0].bank] = 1'b1;
          bank_addr[set][wq_q[set][0].bank] = wq_q[set][0].row;
          bank_wdata[set][wq_q[set][0].bank] = wq_q[set][0].data;
        end
      end else if (wq_in_valid[set]) begin
        if (!(ovr_set_hit[set] && wq_in[set].bank == ovr_bank)) begin
          wq_bypass[set] = 1'b1;
          bank_write[set][wq_in[set].bank] = 1'b1;
          bank_addr[set][wq_in[set].bank] = wq_in[set].row;
          bank_wdata[set][wq_in[set].bank] = wq_in[set].data;
        end
      end
    end

    // A beat read waits while its word is still queued, so it never reads old data.
    if (wread_want && wread_strobe && !wjob_fill_q &&
        !bank_read[wread_set][wjob_beat_q] && !bank_write[wread_set][wjob_beat_q] &&
        !wread_pending) begin
      wread_go = 1'b1;
      bank_read[wread_set][wjob_beat_q] = 1'b1;
      bank_addr[wread_set][wjob_beat_q] = phys_row(wjob_phys_q);
    end
  end

  // pending check of the beat read against both queues
  always_comb begin
    wread_pending = 1'b0;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (QueueW'(i) < wq_count_q[wread_set] && wq_q[wread_set][i].bank == wjob_beat_q &&
          wq_q[wread_set][i].row == phys_row(wjob_phys_q)) begin
        wread_pending = 1'b1;
      end
    end
  end

  for (genvar set = 0; set < 2; set++) begin : gen_full
    assign wq_full_drop[set] = wq_in_valid[set] & ~wq_bypass[set] & ~wq_drain[set] &
        (wq_count_q[set] == QueueW'(QueueDepth));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wq_count_q <= '0;
      wq_q <= '0;
    end else begin
      for (int unsigned set = 0; set < 2; set++) begin
        logic [QueueW-1:0] level;
        level = wq_count_q[set];
        if (wq_drain[set]) begin
          for (int unsigned i = 0; i + 1 < QueueDepth; i++) begin
            wq_q[set][i] <= wq_q[set][i+1];
          end
          level = level - 1'b1;
        end
        if (wq_in_valid[set] && !wq_bypass[set] && level < QueueW'(QueueDepth)) begin
          wq_q[set][level] <= wq_in[set];
          level = level + 1'b1;
        end
        wq_count_q[set] <= level;
      end
    end
  end

  // override data, from the bank or from a queued push
  logic                 ovr_set_q;
  logic [  T2BeatW-1:0] ovr_bank_q;
  logic                 ovr_fwd_q;
  logic [ MgrDataW-1:0] ovr_fwd_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ovr_set_q <= 1'b0;
      ovr_bank_q <= '0;
      ovr_fwd_q <= 1'b0;
      ovr_fwd_data_q <= '0;
    end else begin
      ovr_set_q <= phys_set(ovr_phys_i);
      ovr_bank_q <= ovr_bank;
      ovr_fwd_q <= 1'b0;
      if (ovr_valid_i) begin
        for (int unsigned i = 0; i < QueueDepth; i++) begin
          if (QueueW'(i) < wq_count_q[phys_set(ovr_phys_i)] &&
              wq_q[phys_set(ovr_phys_i)][i].bank == ovr_bank &&
              wq_q[phys_set(ovr_phys_i)][i].row == phys_row(ovr_phys_i)) begin
            ovr_fwd_q <= 1'b1;
            ovr_fwd_data_q <= wq_q[phys_set(ovr_phys_i)][i].data;
          end
        end
      end
    end
  end

  assign ovr_data_o = ovr_fwd_q ? ovr_fwd_data_q : bank_rdata[ovr_set_q][ovr_bank_q];

  // MANAGER WRITES
  // One job at a time: its AW and its W beats. A fill job has zero data.
  logic [FillW-1:0]       fill_ptr_q;
  logic                   fill_issued_q;
  logic [FillW:0]         fill_unanswered_q;
  logic [FillGapW-1:0]    fill_gap_q;
  logic                   fill_gap_done_q;
  logic                   filled_q;
  logic [WriteCountW-1:0] writes_out;
  logic                   start_job;
  logic                   start_fill;
  logic                   aw_valid_q;
  logic [ MgrAddrW-1:0]   aw_addr_q;
  logic [          7:0]  aw_len_q;
  logic                   aw_fire;
  logic                   b_fire;
  logic [            1:0] w_count_q;  // beats held or in flight toward the W register
  logic                   w_valid_q;
  logic [ MgrDataW-1:0]   w_data_q;
  logic [ MgrStrbW-1:0]   w_strb_q;
  logic                   w_last_q;
  logic                   w_fire;
  logic                   wbeat_valid;  // a beat enters the W register next cycle
  logic                   wbeat_zero_q;
  logic                   wbeat_issue_q;
  logic                   wbeat_last_q;
  logic                   wbeat_strobe_q;
  logic                   wbeat_set_q;
  logic [  T2BeatW-1:0]   wbeat_bank_q;
  logic                   wbeat_take;

  logic                   aw_fill_q;
  logic [    PwbPlaceW-1:0]   aw_phys_q;

  localparam int unsigned ReqTotalW = $clog2(MgrMaxRequests + 1);

  assign aw_fire = m_axi_awvalid_o & m_axi_awready_i;
  assign w_fire  = m_axi_wvalid_o & m_axi_wready_i;
  assign b_fire  = m_axi_bvalid_i;

  // a job starts when the previous one has read all its beats and its AW has gone
  assign start_job = (!wjob_valid_q || (wjob_beat_q == wjob_last_q && wbeat_take)) &&
      !aw_valid_q && (writes_out < WriteCountW'(MgrMaxWrites));
  assign send_pop = start_job & (send_count_q != 0);
  assign start_fill = start_job & (send_count_q == 0) & ~fill_issued_q & fill_gap_done_q &
      ~rd_waiting_i &
      ((ReqTotalW'(writes_out) + ReqTotalW'(rd_outstanding_i)) < ReqTotalW'(MgrMaxRequests));

  assign wread_want = wjob_valid_q & (w_count_q < 2'd2);
  assign wbeat_take = wjob_valid_q & (w_count_q < 2'd2) &
      (wjob_fill_q | ~wread_strobe | wread_go);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wjob_valid_q <= 1'b0;
      wjob_fill_q <= 1'b0;
      wjob_phys_q <= '0;
      wjob_beat_q <= '0;
      wjob_last_q <= '0;
      aw_valid_q <= 1'b0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
      fill_ptr_q <= '0;
      fill_issued_q <= 1'b0;
      fill_gap_q <= '0;
      fill_gap_done_q <= 1'b1;
    end else begin
      if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end

      if (wbeat_take) begin
        wjob_beat_q <= wjob_beat_q + 1'b1;
        if (wjob_beat_q == wjob_last_q) begin
          wjob_valid_q <= 1'b0;
        end
      end

      if (!fill_gap_done_q) begin
        fill_gap_q <= fill_gap_q + 1'b1;
        if (fill_gap_q == '1) begin
          fill_gap_done_q <= 1'b1;
        end
      end

      if (send_pop) begin
        wjob_valid_q <= 1'b1;
        wjob_fill_q <= 1'b0;
        wjob_phys_q <= send_q[0];
        wjob_beat_q <= first_q[send_q[0]];
        wjob_last_q <= last_q[send_q[0]];
        aw_valid_q <= 1'b1;
        aw_addr_q <= T2ShareBase +
            MgrAddrW'({block_q[send_q[0]], first_q[send_q[0]]}) * MgrAddrW'(ShareBytes);
        aw_len_q <= 8'(last_q[send_q[0]] - first_q[send_q[0]]);
      end else if (start_fill) begin
        wjob_valid_q <= 1'b1;
        wjob_fill_q <= 1'b1;
        wjob_phys_q <= '0;
        wjob_beat_q <= '0;
        wjob_last_q <= '1;
        aw_valid_q <= 1'b1;
        aw_addr_q <= T2ShareBase + MgrAddrW'({fill_ptr_q, T2BeatW'(0)}) * MgrAddrW'(ShareBytes);
        aw_len_q <= 8'(MgrBlockWords - 1);
        if (fill_ptr_q == '1) begin
          fill_issued_q <= 1'b1;
        end else begin
          fill_ptr_q <= fill_ptr_q + 1'b1;
        end
        fill_gap_q <= '0;
        fill_gap_done_q <= 1'b0;
      end
    end
  end

  assign m_axi_awid_o = MgrReadIdW'(MgrWriteId);
  assign m_axi_awaddr_o = aw_addr_q;
  assign m_axi_awlen_o = aw_len_q;
  assign m_axi_awvalid_o = aw_valid_q;

  // beat pipeline: a bank read this cycle gives the data next cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wbeat_issue_q <= 1'b0;
      wbeat_zero_q <= 1'b0;
      wbeat_last_q <= 1'b0;
      wbeat_strobe_q <= 1'b0;
      wbeat_set_q <= 1'b0;
      wbeat_bank_q <= '0;
    end else begin
      wbeat_issue_q <= wbeat_take;
      wbeat_zero_q <= wjob_fill_q | ~wread_strobe;
      wbeat_last_q <= wjob_beat_q == wjob_last_q;
      wbeat_strobe_q <= wread_strobe;
      wbeat_set_q <= wread_set;
      wbeat_bank_q <= wjob_beat_q;
    end
  end

  assign wbeat_valid = wbeat_issue_q;

  // two-place W buffer, so the bank read runs one beat ahead
  logic          wbuf_valid_q;
  logic [MgrDataW-1:0] wbuf_data_q;
  logic [MgrStrbW-1:0] wbuf_strb_q;
  logic          wbuf_last_q;
  logic [MgrDataW-1:0] wbeat_data;

  assign wbeat_data = wbeat_zero_q ? '0 : bank_rdata[wbeat_set_q][wbeat_bank_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
      w_last_q <= 1'b0;
      wbuf_valid_q <= 1'b0;
      wbuf_data_q <= '0;
      wbuf_strb_q <= '0;
      wbuf_last_q <= 1'b0;
      w_count_q <= '0;
    end else begin
      w_count_q <= w_count_q + 2'(wbeat_take) - 2'(w_fire);
      if (!w_valid_q || w_fire) begin
        if (wbuf_valid_q) begin
          w_valid_q <= 1'b1;
          w_data_q <= wbuf_data_q;
          w_strb_q <= wbuf_strb_q;
          w_last_q <= wbuf_last_q;
          wbuf_valid_q <= wbeat_valid;
          wbuf_data_q <= wbeat_data;
          wbuf_strb_q <= {MgrStrbW{wbeat_strobe_q}};
          wbuf_last_q <= wbeat_last_q;
        end else begin
          w_valid_q <= wbeat_valid;
          w_data_q <= wbeat_data;
          w_strb_q <= {MgrStrbW{wbeat_strobe_q}};
          w_last_q <= wbeat_last_q;
        end
      end else if (wbeat_valid) begin
        wbuf_valid_q <= 1'b1;
        wbuf_data_q <= wbeat_data;
        wbuf_strb_q <= {MgrStrbW{wbeat_strobe_q}};
        wbuf_last_q <= wbeat_last_q;
      end
    end
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_wdata_o = w_data_q;
  assign m_axi_wstrb_o = w_strb_q;
  assign m_axi_wlast_o = w_last_q;

  // RESPONSES
  // B returns in AW order on the one write ID. A request that left before its B is late.
  logic [MgrMaxWrites-1:0]                bq_fill_q;
  logic [MgrMaxWrites-1:0]                bq_left_q;
  logic [MgrMaxWrites-1:0][PwbPlaceW-1:0] bq_phys_q;
  logic [ WriteCountW-1:0]                bq_count_q;
  logic                                   b_match;

  assign writes_out = bq_count_q;
  assign b_match = b_fire & (bq_count_q != 0) & (m_axi_bid_i == MgrReadIdW'(MgrWriteId));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bq_fill_q <= '0;
      bq_left_q <= '0;
      bq_phys_q <= '0;
      bq_count_q <= '0;
    end else begin
      logic [WriteCountW-1:0] level;
      logic [MgrMaxWrites-1:0] left_now;
      level = bq_count_q;
      for (int unsigned i = 0; i < MgrMaxWrites; i++) begin
        left_now[i] = 1'b0;
        if (WriteCountW'(i) < bq_count_q && !bq_fill_q[i] && leave[bq_phys_q[i]]) begin
          left_now[i] = 1'b1;
        end
      end
      if (b_match) begin
        for (int unsigned i = 0; i + 1 < MgrMaxWrites; i++) begin
          bq_fill_q[i] <= bq_fill_q[i+1];
          bq_left_q[i] <= bq_left_q[i+1] | left_now[i+1];
          bq_phys_q[i] <= bq_phys_q[i+1];
        end
        level = level - 1'b1;
      end else begin
        bq_left_q <= bq_left_q | left_now;
      end
      if (aw_fire) begin
        bq_fill_q[level] <= aw_fill_q;
        bq_left_q[level] <= ~aw_fill_q & (~used_q[aw_phys_q] | leave[aw_phys_q]);
        bq_phys_q[level] <= aw_phys_q;
        level = level + 1'b1;
      end
      bq_count_q <= level;
    end
  end

  // the job of the AW held at the port
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_fill_q <= 1'b0;
      aw_phys_q <= '0;
    end else if (send_pop) begin
      aw_fill_q <= 1'b0;
      aw_phys_q <= send_q[0];
    end else if (start_fill) begin
      aw_fill_q <= 1'b1;
      aw_phys_q <= '0;
    end
  end

  assign late_b_o = b_match & ~bq_fill_q[0] & bq_left_q[0];
  // SLVERR and DECERR, EXOKAY is not returned for a normal write
  assign write_error_o = b_match & m_axi_bresp_i[1];

  // Words above the region and the processor port's write-back fields are not used.
  logic unused_inputs;
  assign unused_inputs = ^{m_axi_bresp_i[0], proc_push.addr, wb_push.addr, proc_push.writeback,
                           proc_push.stamp, proc_push.rebuild, proc_push.skip};
  assign stray_o = b_fire & ~b_match;

  // FILL STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_unanswered_q <= '0;
      filled_q <= 1'b0;
    end else begin
      fill_unanswered_q <= fill_unanswered_q + (FillW + 1)'(start_fill) -
          (FillW + 1)'(b_match & bq_fill_q[0]);
      if (fill_issued_q && fill_unanswered_q == '0 && !start_fill) begin
        filled_q <= 1'b1;
      end
    end
  end

  assign filled_o = filled_q & rst_ni;
  assign fill_progress_o = fill_ptr_q[FillW-1-:8];

endmodule
