// ENERGY HOOK
// SC-datapath enabled cycles are the sum of the power unit's path enables over the cycles of
// a slot. A decode starts on each rise of the slot 0 enable.
longint energy_path_cycles;
int energy_decodes;
logic energy_first_before;

always @(posedge clk) begin
  if (!rst_n) begin
    energy_first_before <= 1'b0;
  end else begin
    energy_path_cycles += longint'($countones(dut.pwr_bus.path_en));
    if (dut.pwr_bus.path_en[0] && !energy_first_before) energy_decodes++;
    energy_first_before <= dut.pwr_bus.path_en[0];
  end
end

// ENERGY FIGURES
// Noise-only candidates come in pairs: the "noise" slot starts at L = 2 with early
// termination and escalation, the "full" slot decodes the same LLRs at L = 8 without early
// termination. The codeword sets at the operating points are counted for their escalation
// share. The other-RNTI and all-saturated sets have no target, only the per-slot check.
localparam real EnergyRatioTarget = 0.50;
localparam real EscalationShareTarget = 0.10;

function automatic bit energy_share_set(string name);
  return name.len() > 1 && name[0] == "a" && name[1] >= "0" && name[1] <= "9";
endfunction

function automatic int energy_al_code(slot_case slot);
  logic [127:0] beat;
  if (!slot.find_mem({slot.table_addr() [39:4], 4'd0}, beat)) return -1;
  return int'(unpack_desc(beat).al);
endfunction

task automatic test_energy();
  longint noise_cycles[int];
  longint full_cycles[int];
  int noise_al[int];  // AL code of each noise candidate
  bit noise_up[int];
  int noise_escalated;
  int set_count[string];
  int set_escalated[string];
  int minimum;
  int fd;
  string path;
  string line;
  real ratio_sum;
  real noise_sum;
  real full_sum;
  int pairs;
  string energy_points[3] = '{"a40_al1", "a40_al4", "a100_al8"};

  read_cases(1);
  if (!$value$plusargs("energy_min=%d", minimum)) minimum = 1;
  mem.set_profile(0, 2, 100, 0);
  axis.gap_percent = 0;
  apb.max_gap = 0;
  noise_escalated = 0;

  foreach (cases[i]) begin
    slot_case slot;
    bit escalated;
    slot = cases[i];
    if (slot.energy_set == "") begin
      note(0, $sformatf("slot %s: no energy line", slot.id));
      continue;
    end
    energy_path_cycles = 0;
    energy_decodes = 0;
    run_slot(slot);
    escalated = energy_decodes > 1;
    note(energy_decodes == 1 + slot.energy_escalate, $sformatf(
         "slot %s (%s): %0d decodes, the model escalates %0d", slot.id, slot.energy_set,
         energy_decodes, slot.energy_escalate));
    case (slot.energy_set)
      "noise": begin
        noise_cycles[slot.energy_candidate] = energy_path_cycles;
        noise_al[slot.energy_candidate] = energy_al_code(slot);
        noise_up[slot.energy_candidate] = escalated;
        noise_escalated += int'(escalated);
      end
      "full": full_cycles[slot.energy_candidate] = energy_path_cycles;
      default: begin
        if (!set_count.exists(slot.energy_set)) begin
          set_count[slot.energy_set] = 0;
          set_escalated[slot.energy_set] = 0;
        end
        set_count[slot.energy_set]++;
        set_escalated[slot.energy_set] += int'(escalated);
      end
    endcase
  end

  // Noise-only candidates against their full decodes
  ratio_sum = 0.0;
  noise_sum = 0.0;
  full_sum = 0.0;
  pairs = 0;
  foreach (noise_cycles[c]) begin
    if (!full_cycles.exists(c) || full_cycles[c] == 0) continue;
    ratio_sum += real'(noise_cycles[c]) / real'(full_cycles[c]);
    noise_sum += real'(noise_cycles[c]);
    full_sum += real'(full_cycles[c]);
    pairs++;
  end
  note(pairs == noise_cycles.size() && pairs == full_cycles.size(),
       $sformatf("energy: %0d noise slots and %0d full slots form %0d pairs", noise_cycles.size(),
                 full_cycles.size(), pairs));
  if (!$value$plusargs("energy_file=%s", path)) path = "energy.txt";
  fd = $fopen(path, "w");
  require(fd != 0, $sformatf("energy: cannot write %s", path));
  if (pairs > 0) begin
    line = $sformatf(
        "noise, all ALs: %0d candidates, mean ratio %.4f (target %.2f), mean path cycles %.1f against %.1f, escalated %0d",
        pairs, ratio_sum / pairs, EnergyRatioTarget, noise_sum / pairs, full_sum / pairs,
        noise_escalated);
    $display("energy %s", line);
    if (fd != 0) $fdisplay(fd, "%s", line);
    note(ratio_sum / pairs <= EnergyRatioTarget, {"energy ", line});
  end else begin
    note(0, "energy: no noise-only pairs, the noise figure cannot be measured");
  end
  note(pairs >= minimum, $sformatf("energy: %0d noise candidates, %0d needed", pairs, minimum));

  // Each AL alone, reported beside the figure over all ALs
  for (int al = 0; al < 5; al++) begin
    real al_ratio_sum;
    int al_pairs;
    int al_escalated;
    al_ratio_sum = 0.0;
    al_pairs = 0;
    al_escalated = 0;
    foreach (noise_cycles[c]) begin
      if (noise_al[c] != al || !full_cycles.exists(c) || full_cycles[c] == 0) continue;
      al_ratio_sum += real'(noise_cycles[c]) / real'(full_cycles[c]);
      al_escalated += int'(noise_up[c]);
      al_pairs++;
    end
    if (al_pairs == 0) continue;
    line = $sformatf(
        "noise AL %0d (information, not a check): %0d candidates, mean ratio %.4f, escalated %0d",
        1 << al, al_pairs, al_ratio_sum / al_pairs, al_escalated);
    $display("energy %s", line);
    if (fd != 0) $fdisplay(fd, "%s", line);
  end

  // Escalation share per codeword set
  foreach (set_count[name]) begin
    real share;
    share = real'(set_escalated[name]) / real'(set_count[name]);
    if (!energy_share_set(name)) begin
      line = $sformatf("%s: %0d candidates, escalated %0d as the model predicts", name,
                       set_count[name], set_escalated[name]);
      $display("energy %s", line);
      if (fd != 0) $fdisplay(fd, "%s", line);
      continue;
    end
    line = $sformatf("%s: %0d candidates, escalated %0d, share %.4f (target %.2f)", name,
                     set_count[name], set_escalated[name], share, EscalationShareTarget);
    $display("energy %s", line);
    if (fd != 0) $fdisplay(fd, "%s", line);
    note(share <= EscalationShareTarget, {"energy ", line});
    note(set_count[name] >= minimum, $sformatf("energy: %0d candidates in %s, %0d needed",
                                               set_count[name], name, minimum));
  end
  foreach (energy_points[p])
    if (!set_count.exists(energy_points[p]))
      note(0, $sformatf("energy %s: no candidates, the escalation share cannot be measured",
                        energy_points[p]));
  if (fd != 0) $fclose(fd);
endtask
