// Ring cases that no other ring test reaches, included in tb_ring

// Direction 1 loses four test frames on cable 1, so S0 enters one-way loss at the end of the
// second urgent round. Nothing is lost after that, and the next round, which carries the locate
// flag, comes back both ways. That ends the loss state without a topology change, and the rounds
// after it carry the flag no more.
task automatic test_ring_one_way_heals();
  localparam int Spoiled = 4;
  realtime found_at, closed_at;
  logic [31:0] miss;
  logic [7:0] causes;
  int unsigned counts[NumRingCnt];

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_irq_clear(0);
  case_watch_start();

  case_spoil(2, 0, CaseTest, 0, 0, $realtime + 1_000_000.0, Spoiled);
  case_wait_state(0, CaseLoss, 700.0, "with direction 1 spoiled", found_at);
  case_expect_status(0, 8'h0B, 8'h3F, "with direction 1 spoiled");
  case_irq(0, causes);
  if (!causes[IrqTestLoss]) tb_error("S0 did not raise the test-loss cause at one-way loss");
  case_expect_ports(0, CaseForwarding, CaseBlocking, "during one-way loss");
  case_wait_state(0, CaseClosed, 300.0, "after the spoiled frames", closed_at);
  $display("ring_one_way_heals: one-way loss from %0.2f us to %0.2f us", found_at / 1000.0,
           closed_at / 1000.0);

  wait_us(250.0);
  case_check_loss_rounds(found_at, closed_at, 1, "during one-way loss");
  foreach (case_log[0][0].frames[i]) begin
    case_sent entry = case_log[0][0].frames[i];
    if (case_match(entry, CaseTest, 0, closed_at + 2_000.0, 0, 0) && entry.flags != 0)
      tb_error($sformatf("round %0d after one-way loss ended has flags 0x%02h", entry.seq,
                         entry.flags));
  end
  case_expect_status(0, 8'h01, 8'h3F, "after one-way loss ended");
  case_expect_ports(0, CaseForwarding, CaseBlocking, "after one-way loss ended");
  case_read(0, RegRingMiss, miss);
  if (miss[11:0] != 0) tb_error($sformatf("S0 miss counts 0x%03h after one-way loss ended", miss[11:0]));
  case_counts(0, counts);
  if (counts[RCNT_LOSS] != 1 || counts[RCNT_OPENED] != 0 || counts[RCNT_TOPO_SENT] != 0)
    tb_error($sformatf("S0 counts %0d one-way losses, %0d openings and %0d changes sent, expected 1, 0 and 0",
                       counts[RCNT_LOSS], counts[RCNT_OPENED], counts[RCNT_TOPO_SENT]));
  if (case_count(0, 0, CaseChange) + case_count(0, 1, CaseChange) != 0)
    tb_error("S0 sent a topology change when one-way loss ended");
  for (int s = 1; s < NumSwitches; s++) case_expect_ports(s, CaseForwarding, CaseForwarding, "at the end");
  case_check_spoiled(2, 0, Spoiled);
  if (case_spoiled[2][0] != Spoiled)
    tb_error($sformatf("%0d test frames were spoiled, expected %0d", case_spoiled[2][0], Spoiled));
  rule_end_probes();
endtask

// Cable 1 fails and comes back, so S1 holds its port 1 and S2 its port 0. The cable fails again
// while the ports are held, before the manager's closing change can release them. A held port
// whose link fails stops being held, without an interrupt. The second repair closes the ring.
task automatic test_ring_held_port_fails();
  realtime at, limit;
  logic [31:0] status;
  logic [7:0] causes;
  bit usable[NumSwitches];
  bit cut[NumSwitches];

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();

  sb.change_begin();
  case_cut(1, 0.0, 0.0);
  case_wait_state(0, CaseOpen, 400.0, "after cable 1 failed", at);
  wait_us(500.0);
  case_irq_clear(1);

  // the repair, and the second failure once S1 holds its port
  restore_ring_cable(1);
  limit = $realtime + 50_000.0;
  do case_status(1, status); while (!status[RingStatusHeld+1] && $realtime < limit);
  if (!status[RingStatusHeld+1]) tb_error("S1 did not hold port 1 after the repair");
  case_irq(1, causes);
  if (!causes[IrqRingState]) tb_error("S1 did not raise the ring-state cause when it held port 1");
  case_irq_clear(1);
  case_cut(1, 0.0, 0.0);

  wait_us(20.0);
  case_status(1, status);
  if (status[RingStatusHeld+:RingStatusHeldW] != 0)
    tb_error($sformatf("S1 still holds ports 0x%0h after its held port failed", status[5:4]));
  case_expect_ports(1, CaseForwarding, CaseDisabled, "after its held port failed");
  case_irq(1, causes);
  if (causes[IrqRingState]) tb_error("S1 raised the ring-state cause when its held port failed");
  case_expect_state(0, CaseOpen, "with cable 1 down again");

  wait_us(450.0);
  sb.change_end();
  cut = '{0, 1, 0, 0};
  case_settle_model(0, cut);
  case_expect_model_ports("with cable 1 down again");
  usable = '{1, 0, 1, 1};
  case_probe_all(usable, "with cable 1 down again");

  sb.change_begin();
  restore_ring_cable(1);
  case_wait_state(0, CaseClosed, 800.0, "after cable 1 was repaired again", at);
  wait_us(450.0);
  sb.change_end();
  for (int s = 1; s < NumSwitches; s++) case_expect_status(s, 8'h01, 8'h33, "at the end");
  rule_end_probes();
endtask

// dispatch

function automatic bit cover_ring_test(string name);
  return name inside {"ring_one_way_heals", "ring_held_port_fails"};
endfunction

task automatic run_cover_ring_test(string name);
  case_begin(name == "ring_held_port_fails" ? 3_500 : 2_500);
  learn_ring();
  case_enable(100);
  case (name)
    "ring_one_way_heals": test_ring_one_way_heals();
    "ring_held_port_fails": test_ring_held_port_fails();
    default: ;
  endcase
  case_watch_stop();
  end_test();
endtask
