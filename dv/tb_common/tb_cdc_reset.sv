// tb_cdc_reset: self-checking test of ib_sync_handshake and ib_sync_pulse with ResetTolerant = 1
// when one domain is reset while the other runs.
//
// Words cross from clock a to clock b (unrelated periods) while each domain is reset alone at
// random times, also in the middle of a crossing. Each word carries a sequence number; the
// test notes how many destination resets had happened when the cell took it. Checked: no word
// arrives twice or out of order, every word arrives unchanged, no word taken before a
// destination reset arrives after it, the source never hangs (words keep arriving after every reset), and the
// cell's assertions hold. Then ib_sync_pulse in both directions (a to b and b to a), directed:
// spaced pulses arrive once each; a reset of the source alone, and of the destination alone,
// after the last pulse arrived makes no pulse; a pulse sent while the destination is held in
// reset arrives once after its release; then random pulses with random one-sided resets, where
// no more pulses may arrive than were sent and pulses arrive again after every reset.
// Prints PASS tb_cdc_reset or FAIL tb_cdc_reset last.
module tb_cdc_reset;
  import "DPI-C" function void exit(int code);  // non-zero exit status of a failing run

  localparam int unsigned Resets = 40;
  localparam int unsigned MinWordsPerPhase = 3;

  typedef struct packed {
    logic [15:0] seq;
    logic [15:0] check;       // a function of seq, to see corruption
  } word_t;

  logic        clk_a;
  logic        clk_b;
  logic        rst_a_n;
  logic        rst_b_n;
  int unsigned errors;
  int unsigned dst_epoch;     // destination resets so far
  int unsigned received_total;
  int unsigned received_phase;
  int          last_seq;
  int unsigned taken_epoch[int];   // per sequence number: destination resets when taken

  initial begin
    clk_a = 1'b0;
    forever #4.9 clk_a = !clk_a;
  end

  initial begin
    clk_b = 1'b0;
    #0.7;
    forever #2.3 clk_b = !clk_b;
  end

  task automatic error(string what);
    errors++;
    if (errors <= 20) $display("[%0t] tb_cdc_reset: %s", $time, what);
  endtask

  function automatic logic [15:0] check_of(logic [15:0] seq);
    return ~seq ^ 16'h5AC3;
  endfunction

  logic  src_valid;
  logic  src_ready;
  word_t src_data;
  logic  dst_valid;
  logic  dst_ready;
  word_t dst_data;

  ib_sync_handshake #(
    .data_t       (word_t),
    .ResetTolerant(1'b1)
  ) u_dut (
    .src_clk_i  (clk_a),
    .src_rst_ni (rst_a_n),
    .src_valid_i(src_valid),
    .src_ready_o(src_ready),
    .src_data_i (src_data),
    .dst_clk_i  (clk_b),
    .dst_rst_ni (rst_b_n),
    .dst_valid_o(dst_valid),
    .dst_ready_i(dst_ready),
    .dst_data_o (dst_data)
  );

  // Pulse crossings: index 0 from clock a to clock b, index 1 from b to a.
  logic [1:0]        pulse_src;
  logic [1:0]        pulse_dst;
  longint unsigned   pulses_sent[2];
  longint unsigned   pulses_seen[2];

  ib_sync_pulse #(
    .ResetTolerant(1'b1)
  ) u_pulse_ab (
    .src_clk_i  (clk_a),
    .src_rst_ni (rst_a_n),
    .src_pulse_i(pulse_src[0]),
    .dst_clk_i  (clk_b),
    .dst_rst_ni (rst_b_n),
    .dst_pulse_o(pulse_dst[0])
  );

  ib_sync_pulse #(
    .ResetTolerant(1'b1)
  ) u_pulse_ba (
    .src_clk_i  (clk_b),
    .src_rst_ni (rst_b_n),
    .src_pulse_i(pulse_src[1]),
    .dst_clk_i  (clk_a),
    .dst_rst_ni (rst_a_n),
    .dst_pulse_o(pulse_dst[1])
  );

  initial begin
    pulses_seen[0] = 0;
    forever begin
      @(posedge clk_b);
      if (rst_b_n && pulse_dst[0]) pulses_seen[0]++;
    end
  end

  initial begin
    pulses_seen[1] = 0;
    forever begin
      @(posedge clk_a);
      if (rst_a_n && pulse_dst[1]) pulses_seen[1]++;
    end
  end

  // Edges of the source (dir 0: clock a) or destination clock of a pulse crossing
  task automatic src_edges(int dir, int unsigned n);
    repeat (n) begin
      if (dir == 0) @(posedge clk_a);
      else @(posedge clk_b);
    end
  endtask

  task automatic dst_edges(int dir, int unsigned n);
    src_edges(1 - dir, n);
  endtask

  // One source pulse of one source cycle, driven after a source edge
  task automatic send_pulse(int dir);
    src_edges(dir, 1);
    #0.1;
    pulse_src[dir] = 1'b1;
    pulses_sent[dir]++;
    src_edges(dir, 1);
    #0.1;
    pulse_src[dir] = 1'b0;
  endtask

  task automatic set_reset(int side, logic value);
    if (side == 0) rst_a_n = value;
    else rst_b_n = value;
  endtask

  // Pulses seen on dir within the next n destination cycles must be exactly `expected`.
  task automatic expect_pulses(int dir, int unsigned n, longint unsigned expected, string what);
    longint unsigned seen_at_start;
    seen_at_start = pulses_seen[dir];
    dst_edges(dir, n);
    if (pulses_seen[dir] - seen_at_start != expected) begin
      error($sformatf(
            "pulse %0d: %s: %0d pulses, expected %0d",
            dir,
            what,
            pulses_seen[dir] - seen_at_start,
            expected
            ));
    end
  endtask

  task automatic pulse_directed(int dir);
    longint unsigned seen_at_start;
    // Spaced pulses: one each
    seen_at_start = pulses_seen[dir];
    for (int i = 0; i < 21; i++) begin
      send_pulse(dir);
      src_edges(dir, 30);
    end
    dst_edges(dir, 40);
    if (pulses_seen[dir] - seen_at_start != 21) begin
      error($sformatf("pulse %0d: 21 spaced pulses gave %0d", dir, pulses_seen[dir] - seen_at_start
            ));
    end
    // A source reset alone after the last pulse arrived: nothing
    #0.3;
    set_reset(dir, 1'b0);
    src_edges(dir, 3);
    #0.3;
    set_reset(dir, 1'b1);
    expect_pulses(dir, 60, 0, "source reset alone");
    // A destination reset alone: nothing
    #0.3;
    set_reset(1 - dir, 1'b0);
    dst_edges(dir, 3);
    #0.3;
    set_reset(1 - dir, 1'b1);
    expect_pulses(dir, 60, 0, "destination reset alone");
    // A pulse sent while the destination is held in reset (the source knows it): once after
    #0.3;
    set_reset(1 - dir, 1'b0);
    src_edges(dir, 8);
    send_pulse(dir);
    dst_edges(dir, 30);
    if (pulses_seen[dir] != seen_at_start + 21)
      error($sformatf("pulse %0d: a pulse during reset", dir));
    #0.3;
    set_reset(1 - dir, 1'b1);
    expect_pulses(dir, 60, 1, "pulse sent during a destination reset");
  endtask

  // Random pulses and one-sided resets: never more pulses than sent, progress after each reset
  task automatic pulse_random(int dir);
    longint unsigned seen_before;
    for (int r = 0; r < 20; r++) begin
      seen_before = pulses_seen[dir];
      for (int i = 0; i < 12; i++) begin
        send_pulse(dir);
        src_edges(dir, $urandom_range(40, 0));
      end
      dst_edges(dir, 40);
      if (pulses_seen[dir] == seen_before) error($sformatf("pulse %0d: no pulse after reset", dir));
      if (pulses_seen[dir] > pulses_sent[dir]) begin
        error($sformatf(
              "pulse %0d: %0d pulses seen, %0d sent", dir, pulses_seen[dir], pulses_sent[dir]));
      end
      fork
        begin
          src_edges(dir, $urandom_range(6, 0));
          send_pulse(dir);
        end
        begin
          #($urandom_range(3000, 1) / 100.0);
          set_reset(r % 2, 1'b0);
          repeat ($urandom_range(4, 1)) @(posedge clk_b);
          #0.3;
          set_reset(r % 2, 1'b1);
        end
      join
    end
    dst_edges(dir, 40);
    if (pulses_seen[dir] > pulses_sent[dir]) begin
      error($sformatf(
            "pulse %0d: %0d pulses seen, %0d sent", dir, pulses_seen[dir], pulses_sent[dir]));
    end
  endtask

  // Source: offers a new word whenever the previous one was taken; the sequence number keeps
  // counting through resets, the offered word is held until taken (or the source is reset).
  initial begin : p_src
    logic [15:0] seq;
    src_valid = 1'b0;
    src_data = '0;
    seq = '0;
    forever begin
      @(posedge clk_a);
      if (!rst_a_n) begin
        src_valid <= 1'b0;
      end else if (!src_valid || src_ready) begin
        if (src_valid && src_ready) taken_epoch[int'(src_data.seq)] = dst_epoch;
        if ($urandom % 4 != 0) begin
          seq = seq + 16'd1;
          src_valid <= 1'b1;
          src_data <= '{seq: seq, check: check_of(seq)};
        end else begin
          src_valid <= 1'b0;
        end
      end
    end
  end

  // Destination: random ready; checks every delivered word.
  initial begin : p_dst
    dst_ready = 1'b0;
    forever begin
      @(posedge clk_b);
      if (!rst_b_n) begin
        dst_ready <= 1'b0;
      end else begin
        if (dst_valid && dst_ready) begin
          if (dst_data.check !== check_of(dst_data.seq)) begin
            error($sformatf("word %0d corrupted", dst_data.seq));
          end
          if (int'(dst_data.seq) <= last_seq) begin
            error($sformatf(
                  "word %0d after word %0d: repeated or out of order", dst_data.seq, last_seq));
          end
          if (!taken_epoch.exists(int'(dst_data.seq))) begin
            error($sformatf("word %0d arrived but the source side never gave it", dst_data.seq));
          end else if (taken_epoch[int'(dst_data.seq)] != dst_epoch) begin
            error($sformatf(
                  "word %0d taken seen_at_start destination reset %0d arrived after it",
                  dst_data.seq,
                  dst_epoch
                  ));
          end
          last_seq = int'(dst_data.seq);
          received_total++;
          received_phase++;
        end
        dst_ready <= ($urandom % 3 != 0);
      end
    end
  end

  // Resets: one domain at a time, at a random point, held for a random number of its cycles;
  // the next reset waits until words arrive again.
  initial begin : p_reset
    int unsigned waited;
    errors = 0;
    dst_epoch = 0;
    received_total = 0;
    received_phase = 0;
    last_seq = 0;
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;
    pulse_src = '0;
    pulses_sent[0] = 0;
    pulses_sent[1] = 0;
    #1;
    rst_a_n = 1'b0;
    rst_b_n = 1'b0;
    #50;
    rst_a_n = 1'b1;
    #7;
    rst_b_n = 1'b1;
    for (int unsigned r = 0; r < Resets; r++) begin
      received_phase = 0;
      waited = 0;
      while (received_phase < MinWordsPerPhase && waited < 5000) begin
        @(posedge clk_b);
        waited++;
      end
      if (received_phase < MinWordsPerPhase) begin
        error($sformatf("no progress after reset %0d", r));
        break;
      end
      #($urandom_range(3000, 1) / 100.0);
      if (r % 2 == 0) begin
        dst_epoch++;
        rst_b_n = 1'b0;
        repeat ($urandom_range(4, 1)) @(posedge clk_b);
        #0.3;
        rst_b_n = 1'b1;
      end else begin
        rst_a_n = 1'b0;
        repeat ($urandom_range(4, 1)) @(posedge clk_a);
        #0.3;
        rst_a_n = 1'b1;
      end
    end
    repeat (200) @(posedge clk_b);
    if (received_total < Resets * MinWordsPerPhase) error("too few words arrived");
    $display("tb_cdc_reset: %0d resets, %0d words arrived", Resets, received_total);
    for (int dir = 0; dir < 2; dir++) begin
      pulse_directed(dir);
      pulse_random(dir);
      $display("tb_cdc_reset: pulse crossing %0d: %0d pulses sent, %0d arrived", dir,
               pulses_sent[dir], pulses_seen[dir]);
    end
    if (errors == 0) begin
      $display("PASS tb_cdc_reset");
      $finish;
    end else begin
      $display("FAIL tb_cdc_reset");
      exit(1);
    end
  end
endmodule
