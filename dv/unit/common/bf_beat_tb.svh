// Expected output beats of the pipeline stage testbenches

// Expected output beats in order, with the cycle each must appear in
beat_t expected_beat[$];
longint expected_cycle[$];

function automatic void expect_beat(input beat_t want, input longint when);
  expected_beat.push_back(want);
  expected_cycle.push_back(when);
endfunction

// Next expected beat, for an output beat seen in the given cycle
task automatic take_expected(input longint now, output beat_t want);
  longint when;
  if (expected_beat.size() == 0) fail("unexpected output beat");
  want = expected_beat.pop_front();
  when = expected_cycle.pop_front();
  if (now != when) fail($sformatf("beat out at cycle %0d, expected %0d", now, when));
endtask
