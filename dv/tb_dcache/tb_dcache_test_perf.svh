// Performance test with a zero-wait memory and no backpressure: load-hit latency, load miss to
// first use, and streaming read bandwidth (sequential word loads over fresh lines).
task automatic run_perf();
  longint start;
  int unsigned lines;
  real bw;
  longint hit_lat;
  longint miss_lat;
  max_lat = 0;
  backpressure = 1'b0;
  repeat (10) @(posedge clk);
  push(DC_LOAD, caddr(0, 1, 0));
  wait_idle();
  miss_lat = last_latency;
  push(DC_LOAD, caddr(0, 1, 1));
  wait_idle();
  hit_lat = last_latency;
  lines = 64;
  start = cycle;
  for (int l = 0; l < int'(lines); l++) begin
    for (int w = 0; w < 8; w++) push(DC_LOAD, 32'h8004_0000 + l * 32 + w * 4);
  end
  wait_idle();
  bw = real'(lines * 32) / real'(last_rsp_cycle - start);
  $display("dcache_load_hit_cycles %0d", hit_lat);
  $display("dcache_miss_first_use_cycles %0d", miss_lat);
  $display("dcache_stream_bytes_per_cycle %0.3f", bw);
endtask
