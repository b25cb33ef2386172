  // entries at the carries of the low part of the reference cycle count, 65,536 and 131,072
  // cycles after arm, held in the window of one capture
  task automatic test_cycle_wrap();
    longint ta;
    longint carries[2] = '{64'd65536, 64'd131072};
    int unsigned found;
    deliver_percent = 0;
    arm_capture(1'b1, PRETRIGGER_MAX, 64'h60_0000);
    ta = model_ta;
    foreach (carries[i]) begin
      while (edge_count < ta + carries[i] - 24) step();
      deliver_percent = 100;
      run(48);
      deliver_percent = 0;
    end
    found = 0;
    foreach (model_list[k]) begin
      foreach (carries[i]) if (model_list[k].cycle == ta + carries[i]) found++;
    end
    check(found == 2, $sformatf("%0d of the 2 carry cycles hold an entry before the trigger", found));
    deliver_percent = 100;
    trigger_now = 1'b1;
    wait_drain();
    check(model_state == CAPTURE_DONE, "capture did not reach DONE");
  endtask
