// Entries below the count hold the same beat on both sides
assert (gold_count_q <= 2'd2);
if (gold_count_q != 2'd0) assert (gold_queue_q[263:0] == gate_queue_q[263:0]);
if (gold_count_q == 2'd2) assert (gold_queue_q[527:264] == gate_queue_q[527:264]);
