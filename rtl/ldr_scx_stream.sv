// Input buffer and agreed output FIFO of the exchange streams.
module ldr_scx_stream
  import ldr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    input logic cluster_run_i,
    input logic restart_i,

    // RECORD WORDS
    input  logic                                       take_i,        // active cycle of slot 0
    output logic [StreamWordsPerRecord-1:0]            take_valid_o,
    output logic [StreamWordsPerRecord-1:0][DataW-1:0] take_data_o,
    output logic [StreamWordsPerRecord-1:0][StrbW-1:0] take_keep_o,
    output logic [StreamWordsPerRecord-1:0]            take_last_o,

    // DELIVERY
    input logic deliver_i,  // active cycle of the delivery slot
    input logic [NumChannels-1:0] exclude_i,
    input record_t [NumChannels-1:0] agreed_i,
    output logic [NumChannels-1:0][ErrCountW-1:0] drop_count_o,

    ldr_axis_if.dst s_axis,
    ldr_axis_if.src m_axis
);

  localparam int unsigned BufWords = StreamWordsPerRecord;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned PtrW = $clog2(FifoDepth);
  localparam int unsigned LevelW = PtrW + 1;
  localparam int unsigned TakeRoom = NumChannels * StreamWordsPerRecord;  // one whole delivery
  localparam int unsigned NumCand = NumChannels * StreamWordsPerRecord;
  localparam int unsigned RankW = $clog2(NumCand + 1);
  localparam int unsigned BufCountW = $clog2(BufWords + 1);

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] keep;
    logic             last;
  } stream_word_t;

  typedef struct packed {
    stream_word_t     word;
    logic [ChanW-1:0] source;
  } fifo_entry_t;

  logic [LevelW-1:0] level_q;
  logic              room;

  assign room = level_q <= LevelW'(FifoDepth - TakeRoom);

  // INPUT BUFFER
  // Entry 0 is the oldest word. The words held at the start of slot 0 are taken, and a
  // word accepted in the same cycle stays for the next frame.
  stream_word_t [ BufWords-1:0] buf_q;
  logic         [BufCountW-1:0] buf_count_q;
  stream_word_t                 in_word;
  logic                         accept;
  logic                         take;

  assign s_axis.tready = rst_ni & active_i & cluster_run_i & (buf_count_q < BufCountW'(BufWords));
  assign accept = s_axis.tvalid & s_axis.tready;
  assign in_word = '{data: s_axis.tdata, keep: s_axis.tkeep, last: s_axis.tlast};
  assign take = take_i & cluster_run_i & room & ~restart_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart_i) begin
      buf_count_q <= '0;
    end else if (take) begin
      buf_count_q <= BufCountW'(accept);
    end else if (accept) begin
      buf_count_q <= buf_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      if (take) begin
        buf_q[0] <= in_word;
      end else begin
        buf_q[buf_count_q[0]] <= in_word;
      end
    end
  end

  for (genvar i = 0; i < BufWords; i++) begin : g_take
    assign take_valid_o[i] = take & (buf_count_q > BufCountW'(i));
    assign take_data_o[i]  = take_valid_o[i] ? buf_q[i].data : '0;
    assign take_keep_o[i]  = take_valid_o[i] ? buf_q[i].keep : '0;
    assign take_last_o[i]  = take_valid_o[i] & buf_q[i].last;
  end

  // PUSH CANDIDATES
  // Candidate j is word j mod 2 of source j / 2. The room for a delivery is counted before
  // the pop of the same cycle.
  stream_word_t [NumCand-1:0]            cand_word;
  logic         [NumCand-1:0]            cand_want;
  logic         [NumCand-1:0][RankW-1:0] cand_rank;
  logic         [NumCand-1:0]            cand_keep;
  logic         [NumCand-1:0]            cand_drop;
  logic                                  push_en;
  logic         [ LevelW-1:0]            free;
  logic         [  RankW-1:0]            push_count;

  assign push_en = deliver_i & cluster_run_i;
  assign free = LevelW'(FifoDepth) - level_q;

  for (genvar s = 0; s < NumChannels; s++) begin : g_cand
    assign cand_word[2*s] = '{
            data: agreed_i[s].data0,
            keep: agreed_i[s].keep0,
            last: agreed_i[s].last0
        };
    assign cand_word[2*s+1] = '{
            data: agreed_i[s].data1,
            keep: agreed_i[s].keep1,
            last: agreed_i[s].last1
        };
    assign cand_want[2*s] = push_en & ~exclude_i[s] & agreed_i[s].valid0;
    assign cand_want[2*s+1] = push_en & ~exclude_i[s] & agreed_i[s].valid1;
  end

  always_comb begin
    logic [RankW-1:0] rank;
    rank = '0;
    for (int j = 0; j < NumCand; j++) begin
      cand_rank[j] = rank;
      cand_keep[j] = cand_want[j] & (LevelW'(rank) < free);
      cand_drop[j] = cand_want[j] & ~cand_keep[j];
      rank += RankW'(cand_want[j]);
    end
  end

  always_comb begin
    push_count = '0;
    for (int j = 0; j < NumCand; j++) begin
      push_count += RankW'(cand_keep[j]);
    end
  end

  // OUTPUT FIFO
  fifo_entry_t [FifoDepth-1:0] fifo_q;
  logic        [     PtrW-1:0] rd_ptr_q;
  logic        [     PtrW-1:0] wr_ptr_q;
  logic                        pop;

  assign m_axis.tvalid = rst_ni & active_i & cluster_run_i & (level_q != '0);
  assign m_axis.tdata = fifo_q[rd_ptr_q].word.data;
  assign m_axis.tkeep = fifo_q[rd_ptr_q].word.keep;
  assign m_axis.tlast = fifo_q[rd_ptr_q].word.last;
  assign m_axis.tid = fifo_q[rd_ptr_q].source;
  assign pop = m_axis.tvalid & m_axis.tready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart_i) begin
      level_q  <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
    end else begin
      level_q  <= level_q - LevelW'(pop) + LevelW'(push_count);
      rd_ptr_q <= rd_ptr_q + PtrW'(pop);
      wr_ptr_q <= wr_ptr_q + PtrW'(push_count);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumCand; j++) begin
      if (cand_keep[j]) begin
        fifo_q[wr_ptr_q+PtrW'(cand_rank[j])] <= '{word: cand_word[j], source: ChanW'(j / 2)};
      end
    end
  end

  // DROP COUNTS
  for (genvar s = 0; s < NumChannels; s++) begin : g_drop
    logic [ErrCountW-1:0] count_q;
    logic [  ErrCountW:0] count_sum;

    assign count_sum = {1'b0, count_q} + (ErrCountW + 1)'(cand_drop[2*s]) +
        (ErrCountW + 1)'(cand_drop[2*s+1]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni || restart_i) begin
        count_q <= '0;
      end else if (count_sum[ErrCountW]) begin
        count_q <= '1;
      end else begin
        count_q <= count_sum[ErrCountW-1:0];
      end
    end

    assign drop_count_o[s] = count_q;
  end

  // The source of an input word is this channel.
  logic unused_tid;
  assign unused_tid = ^s_axis.tid;

endmodule
