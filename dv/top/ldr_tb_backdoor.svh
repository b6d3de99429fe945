// Share array backdoor, included in the body of ldr_tb_top. This is the only place
// that knows the path into the behavioural SRAM models.

// Waits until the word's bank queue is empty, since a queued write is not yet in the
// array.
task automatic backdoor_settle(input int chan, input longint word);
  int guard;
  int queued;
  guard = 0;
  forever begin
  case (chan * 4 + int'(word[1:0]))
    0: queued = int'(g_chan[0].u_dut.u_share.u_wq.count_q[0]);
    1: queued = int'(g_chan[0].u_dut.u_share.u_wq.count_q[1]);
    2: queued = int'(g_chan[0].u_dut.u_share.u_wq.count_q[2]);
    3: queued = int'(g_chan[0].u_dut.u_share.u_wq.count_q[3]);
    4: queued = int'(g_chan[1].u_dut.u_share.u_wq.count_q[0]);
    5: queued = int'(g_chan[1].u_dut.u_share.u_wq.count_q[1]);
    6: queued = int'(g_chan[1].u_dut.u_share.u_wq.count_q[2]);
    7: queued = int'(g_chan[1].u_dut.u_share.u_wq.count_q[3]);
    8: queued = int'(g_chan[2].u_dut.u_share.u_wq.count_q[0]);
    9: queued = int'(g_chan[2].u_dut.u_share.u_wq.count_q[1]);
    10: queued = int'(g_chan[2].u_dut.u_share.u_wq.count_q[2]);
    11: queued = int'(g_chan[2].u_dut.u_share.u_wq.count_q[3]);
    12: queued = int'(g_chan[3].u_dut.u_share.u_wq.count_q[0]);
    13: queued = int'(g_chan[3].u_dut.u_share.u_wq.count_q[1]);
    14: queued = int'(g_chan[3].u_dut.u_share.u_wq.count_q[2]);
    default: queued = int'(g_chan[3].u_dut.u_share.u_wq.count_q[3]);
  endcase
    if (queued == 0) break;
    cycles(1);
    if (++guard > 4 * FrameCycles) $fatal(1, "share backdoor: bank queue of word %0h never drains", word);
  end
endtask

task automatic share_poke(input int chan, input longint word, input logic [ShareW-1:0] share);
  longint row;
  backdoor_settle(chan, word);
  row = (word % (longint'(1) << WordsLog2)) >> 2;
  case (chan * 4 + int'(word[1:0]))
    0: g_chan[0].u_dut.u_share.gen_bank[0].u_sram.mem[row] = share;
    1: g_chan[0].u_dut.u_share.gen_bank[1].u_sram.mem[row] = share;
    2: g_chan[0].u_dut.u_share.gen_bank[2].u_sram.mem[row] = share;
    3: g_chan[0].u_dut.u_share.gen_bank[3].u_sram.mem[row] = share;
    4: g_chan[1].u_dut.u_share.gen_bank[0].u_sram.mem[row] = share;
    5: g_chan[1].u_dut.u_share.gen_bank[1].u_sram.mem[row] = share;
    6: g_chan[1].u_dut.u_share.gen_bank[2].u_sram.mem[row] = share;
    7: g_chan[1].u_dut.u_share.gen_bank[3].u_sram.mem[row] = share;
    8: g_chan[2].u_dut.u_share.gen_bank[0].u_sram.mem[row] = share;
    9: g_chan[2].u_dut.u_share.gen_bank[1].u_sram.mem[row] = share;
    10: g_chan[2].u_dut.u_share.gen_bank[2].u_sram.mem[row] = share;
    11: g_chan[2].u_dut.u_share.gen_bank[3].u_sram.mem[row] = share;
    12: g_chan[3].u_dut.u_share.gen_bank[0].u_sram.mem[row] = share;
    13: g_chan[3].u_dut.u_share.gen_bank[1].u_sram.mem[row] = share;
    14: g_chan[3].u_dut.u_share.gen_bank[2].u_sram.mem[row] = share;
    default: g_chan[3].u_dut.u_share.gen_bank[3].u_sram.mem[row] = share;
  endcase
endtask

task automatic share_peek(input int chan, input longint word, output logic [ShareW-1:0] share);
  longint row;
  backdoor_settle(chan, word);
  row = (word % (longint'(1) << WordsLog2)) >> 2;
  case (chan * 4 + int'(word[1:0]))
    0: share = g_chan[0].u_dut.u_share.gen_bank[0].u_sram.mem[row];
    1: share = g_chan[0].u_dut.u_share.gen_bank[1].u_sram.mem[row];
    2: share = g_chan[0].u_dut.u_share.gen_bank[2].u_sram.mem[row];
    3: share = g_chan[0].u_dut.u_share.gen_bank[3].u_sram.mem[row];
    4: share = g_chan[1].u_dut.u_share.gen_bank[0].u_sram.mem[row];
    5: share = g_chan[1].u_dut.u_share.gen_bank[1].u_sram.mem[row];
    6: share = g_chan[1].u_dut.u_share.gen_bank[2].u_sram.mem[row];
    7: share = g_chan[1].u_dut.u_share.gen_bank[3].u_sram.mem[row];
    8: share = g_chan[2].u_dut.u_share.gen_bank[0].u_sram.mem[row];
    9: share = g_chan[2].u_dut.u_share.gen_bank[1].u_sram.mem[row];
    10: share = g_chan[2].u_dut.u_share.gen_bank[2].u_sram.mem[row];
    11: share = g_chan[2].u_dut.u_share.gen_bank[3].u_sram.mem[row];
    12: share = g_chan[3].u_dut.u_share.gen_bank[0].u_sram.mem[row];
    13: share = g_chan[3].u_dut.u_share.gen_bank[1].u_sram.mem[row];
    14: share = g_chan[3].u_dut.u_share.gen_bank[2].u_sram.mem[row];
    default: share = g_chan[3].u_dut.u_share.gen_bank[3].u_sram.mem[row];
  endcase
endtask
