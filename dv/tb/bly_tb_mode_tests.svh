// DECIDE WORST CASE
// 12-bit white noise with every tool on, at about 1 and 3 bits per pixel. Decide prices every
// candidate that search keeps with MIP, MTS and the dependent quantizer, its heaviest load, so
// the slices must equal the model's decisions with every tool while every stage keeps 448 cycles
// to each CTU of the frame.

function automatic int stage_slots(int stage);
  case (stage)
    0: return fetch_probe.slots;
    1: return search_probe.slots;
    2: return decide_probe.slots;
    3: return recon_probe.slots;
    default: return code_probe.slots;
  endcase
endfunction

function automatic int stage_bad_slots(int stage);
  case (stage)
    0: return fetch_probe.bad_slots;
    1: return search_probe.bad_slots;
    2: return decide_probe.bad_slots;
    3: return recon_probe.bad_slots;
    default: return code_probe.bad_slots;
  endcase
endfunction

task automatic test_decide_worst();
  int budgets[] = '{16, 48};
  string stages[] = '{"fetch", "search", "decide", "recon", "code"};
  foreach (budgets[i]) begin
    bly_tb_frame frame = new($sformatf("decide-worst-%0d", budgets[i]),
                             bly_tb_image_noise(128, 32, 12, seed + i), 128, 32);
    int ctus = frame.rows_expected * frame.ctu_columns();
    int slots_before[5];
    int bad_before[5];
    frame.depth = 12;
    frame.chroma_420 = 1;
    frame.mip_en = 1;
    frame.mts_en = 1;
    frame.dq_en = 1;
    frame.inter_row_en = i % 2 == 1;
    frame.bpp16 = budgets[i];
    frame.base_qp = 60;
    frame.tools = MODEL_TOOLS_ALL;
    foreach (stages[stage]) begin
      slots_before[stage] = stage_slots(stage);
      bad_before[stage] = stage_bad_slots(stage);
    end

    configure(frame);
    run_and_drain(frame);

    // stage slots of the frame
    foreach (stages[stage]) begin
      int slots = stage_slots(stage) - slots_before[stage];
      int bad = stage_bad_slots(stage) - bad_before[stage];
      if (slots != ctus || bad != 0)
        report_error($sformatf("%s: %s held %0d slots for %0d CTUs, %0d of them not %0d cycles",
                               frame.name, stages[stage], slots, ctus, bad, SLOT_CYCLES));
    end
  end
endtask
