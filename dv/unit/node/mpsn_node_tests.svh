// =============================================================================
// mpsn_node_tests.svh : directed and random tests of the ring node
// =============================================================================

// ===========================================================================
// Conversion and check bytes
// ===========================================================================

task automatic test_convert();
  hdr_t       h;
  obs_t       o;
  word_t      record;
  word_t      value;
  pkt_bytes_t p;
  int         mark;
  int         hec_before;

  sync_host(0, 7'd5, 7'd0, record);
  check(record == 32'h0000_0105, $sformatf("sync op on an empty record returned %08h", record));
  sync_host(1, 7'd40, 7'd0, record);

  access("write 0010", 0, PktWrite, 16'h0010, 32'h1234_5678, '0, NodeOk, '0, 1'b1, h);
  check(inst_value('h10) == 32'h1234_5678, "write 0010 not applied");
  access("read 0010", 0, PktRead, 16'h0010, '0, '0, NodeOk, 32'h1234_5678, 1'b1, h);
  access("cas match", 0, PktCas, 16'h0010, 32'h1234_5678, 32'hAAAA_5555, NodeOk, 32'h1234_5678,
         1'b1, h);
  check(inst_value('h10) == 32'hAAAA_5555, "cas match not applied");
  access("cas mismatch", 0, PktCas, 16'h0010, 32'h0, 32'h1, NodeCasMismatch, 32'hAAAA_5555, 1'b1,
         h);
  check(inst_value('h10) == 32'hAAAA_5555, "cas mismatch wrote");

  // Clear-on-read register through host 1
  inst_regs[ClearOnRead] = 32'h77;
  mark = observed.size();
  h = req_hdr(1, PktRead, 16'(ClearOnRead), 1'b0, next_seq[1]);
  next_seq[1]++;
  send(build(h, '0));
  expect_answer("clear-on-read", h, mark, 1'b1, NodeOk, 1'b0, 32'h77, 1'b1, o);
  check(o.plain[58], "clear-on-read: effect flag clear");
  check(inst_value(ClearOnRead) == 0, "clear-on-read not cleared");
  h.retry = 1'b1;
  mark = observed.size();
  send(build(h, '0));
  expect_answer("clear-on-read retry", h, mark, 1'b1, NodeOk, 1'b1, 32'h77, 1'b1, o);
  check(o.plain[58], "clear-on-read retry: effect flag clear");

  // Corruption of a request before the node: payload, CRC and header bytes
  for (int index = 6; index < 16; index++) begin
    h = req_hdr(0, PktWrite, 16'h0020 + 16'(index), 1'b0, next_seq[0]);
    p = flip_byte(build(h, {32'hC0DE_0000 + index, 32'h0}), index, 8'(1 << (index & 7)));
    sent_writes.push_back('{h, 32'hC0DE_0000 + index, 1'b0});
    mark = observed.size();
    send(p);
    wait_answer(h, mark, 1'b0, AnswerWait, o, mark);
    check(mark == 1, $sformatf("corrupted byte %0d: no answer", index));
    check(o.hec_ok && !o.crc_ok, $sformatf("corrupted byte %0d: response passes its CRC-16", index));
    wait_cycles(200);
    check(writes_of('h20 + index, 32'hC0DE_0000 + index) == 0,
          $sformatf("corrupted byte %0d: write applied", index));
  end
  local_read(2, 16'h8006, value);
  check(value == 32'd10, $sformatf("CRC_ERRORS %0d after 10 corrupted requests", value));

  // The retry of a corrupted write is applied once
  h = req_hdr(0, PktWrite, 16'h0030, 1'b1, next_seq[0]);
  next_seq[0]++;
  mark = observed.size();
  send_logged(h, 32'h0BAD_F00D, '0);
  expect_answer("retry of a corrupted write", h, mark, 1'b1, NodeOk, 1'b0, '0, 1'b1, o);
  check(inst_value('h30) == 32'h0BAD_F00D, "retry of a corrupted write not applied");

  hec_before = m_hec_errors;
  mark = observed.size();
  for (int index = 1; index < 6; index++) begin
    h = req_hdr(0, PktWrite, 16'h0040, 1'b0, next_seq[0]);
    p = flip_byte(build(h, {32'h4040_0000 + index, 32'h0}), index, 8'h10);
    sent_writes.push_back('{h, 32'h4040_0000 + index, 1'b0});
    send(p);
    wait_cycles(64);
  end
  wait_cycles(200);
  check(m_hec_errors == hec_before + 5, "model: header corruption not counted");
  for (int i = mark; i < observed.size(); i++) begin
    check(!observed[i].hec_ok, "request with a corrupted header answered with a good HEC");
  end
  check(writes_of('h40, 32'h4040_0001) + writes_of('h40, 32'h4040_0005) == 0,
        "write with a corrupted header applied");
  local_read(2, 16'h8005, value);
  check(value == 32'(m_hec_errors), $sformatf("HEC_ERRORS %0d, expected %0d", value,
                                              m_hec_errors));

  // Responses of other nodes pass unchanged, corrupted or not, behind an insertion
  ack_min = 0;
  ack_max = 0;
  h = req_hdr(1, PktWrite, 16'h0050, 1'b0, next_seq[1]);
  next_seq[1]++;
  mark = observed.size();
  send_logged(h, 32'h5050_5050, '0);
  for (int i = 0; i < 12; i++) begin
    p = foreign_pkt(1 + (i & 1));
    if (i % 3 == 0) begin
      p = flip_byte(p, 6 + (i % 10), 8'h01);
    end
    send(p);
  end
  expect_answer("write 0050", h, mark, 1'b1, NodeOk, 1'b0, '0, 1'b0, o);
  ack_max = 3;
  finish_checks(1'b1);
endtask

// ===========================================================================
// Record rules
// ===========================================================================

task automatic test_records();
  hdr_t  h;
  hdr_t  first;
  obs_t  o;
  word_t record;
  word_t value;
  int    mark;
  int    accesses;

  // Sync op on an empty record, then on an existing one
  sync_host(0, 7'd20, 7'd3, record);
  check(record == 32'h0000_0114, $sformatf("sync op on an empty record returned %08h", record));
  access("write 0100", 0, PktWrite, 16'h0101, 32'h0101_0101, '0, NodeOk, '0, 1'b1, h);
  sync_host(0, 7'd90, 7'd4, record);
  check(record == 32'h0000_0195, $sformatf("sync op on an existing record returned %08h", record));
  local_read(2, 16'h8014, value);
  check(value == 32'h0000_0104, $sformatf("BCAST_RECORD[0] %08h after a sync op", value));

  // Retry of a done write answered from the cache
  accesses = inst_accesses;
  h.retry = 1'b1;
  mark = observed.size();
  send(build(h, {32'h0101_0101, 32'h0}));
  expect_answer("retry from the cache", h, mark, 1'b1, NodeOk, 1'b1, '0, 1'b1, o);
  wait_cycles(100);
  check(inst_accesses == accesses, "retry from the cache reached the instrument");

  // Retry while queued is answered PENDING
  ack_min = 60;
  ack_max = 60;
  h = req_hdr(0, PktWrite, 16'h0102, 1'b0, next_seq[0]);
  next_seq[0]++;
  mark = observed.size();
  send_logged(h, 32'h0102_0102, '0);
  expect_answer("slow write", h, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  wait_cycles(40);
  h.retry = 1'b1;
  mark = observed.size();
  send_logged(h, 32'h0102_0102, '0);
  expect_answer("retry while queued", h, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  local_read(2, 16'h8008, value);
  check(value[10:8] == 3'b001, $sformatf("NODE_STATUS %08h with the entry of host 0 busy", value));

  // BUSY for another request of the same host
  first = h;
  first.retry = 1'b0;
  h = req_hdr(0, PktWrite, 16'h0103, 1'b0, next_seq[0]);
  next_seq[0]++;
  mark = observed.size();
  send_logged(h, 32'h0103_0103, '0);
  expect_answer("BUSY", h, mark, 1'b1, NodeBusy, 1'b0, '0, 1'b1, o);
  wait_answer(first, 0, 1'b1, AnswerWait, o, mark);
  check(mark == 1, "slow write never answered FINAL");
  ack_min = 0;
  ack_max = 3;
  wait_cycles(100);
  check(writes_of('h102, 32'h0102_0102) == 1, "slow write not applied exactly once");
  check(writes_of('h103, 32'h0103_0103) == 0, "write answered BUSY applied");

  // Host 3 is answered BUSY and changes nothing
  h = make_hdr(KindRequest, NodeId, 4'd1, 2'd3, PktWrite, 1'b0, 7'd0, 16'h0104);
  mark = observed.size();
  send_logged(h, 32'h0104_0104, '0);
  expect_answer("host 3", h, mark, 1'b1, NodeBusy, 1'b0, '0, 1'b1, o);

  // Sequence wrap over requests that were not done
  sync_host(1, 7'd10, 7'd0, record);
  access("write 0110", 1, PktWrite, 16'h0110, 32'h0110_0001, '0, NodeOk, '0, 1'b1, first);
  @(negedge clk);
  inst_reset(1'b0);
  wait_cycles(100);
  for (int i = 1; i <= 128; i++) begin
    h = req_hdr(1, PktWrite, 16'h0111, 1'b0, first.seq + 7'(i));
    send_logged(h, 32'h0111_0000 + i, '0);
  end
  wait_cycles(128 * 16 + 100);
  @(negedge clk);
  inst_reset(1'b1);
  wait_cycles(200);
  local_read(2, 16'h8011, value);
  check(value == {23'h0, 1'b1, 1'b1, first.seq}, $sformatf(
        "RECORD[1] %08h after 128 requests answered INST_RESET", value));
  first.retry = 1'b1;
  mark = observed.size();
  send_logged(first, 32'h0110_0002, '0);
  expect_answer("wrapped retry", first, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  wait_answer(first, mark, 1'b1, AnswerWait, o, mark);
  twice_ok.push_back(32'h0110_0002);
  check(mark == 1 && !o.plain[57], "wrapped retry answered from a stale cache");
  check(inst_value('h110) == 32'h0110_0002, "wrapped retry not applied");
  next_seq[1] = first.seq + 7'd1;

  // NO_RECORD after a ring-side reset, until a sync op
  ring_reset(8);
  wait_sync();
  h = req_hdr(0, PktWrite, 16'h0120, 1'b1, next_seq[0]);
  mark = observed.size();
  send_logged(h, 32'h0120_0120, '0);
  expect_answer("retry after a ring-side reset", h, mark, 1'b1, NodeNoRecord, 1'b0, '0, 1'b1, o);
  local_read(2, 16'h8010, value);
  check(value == 32'h0, $sformatf("RECORD[0] %08h after NO_RECORD", value));
  h.tag++;
  mark = observed.size();
  send_logged(h, 32'h0120_0121, '0);
  expect_answer("second retry", h, mark, 1'b1, NodeNoRecord, 1'b0, '0, 1'b1, o);
  sync_host(0, 7'd60, 7'd0, record);
  check(record == 32'h0000_013C, $sformatf("sync op after NO_RECORD returned %08h", record));
  check(writes_of('h120, 32'h0120_0120) + writes_of('h120, 32'h0120_0121) == 0,
        "write answered NO_RECORD applied");
  finish_checks(1'b1);
endtask

// ===========================================================================
// Node-local registers
// ===========================================================================

task automatic test_local();
  hdr_t  h;
  word_t value;
  access("NODE_INFO", 0, PktRead, 16'h8000, '0, '0, NodeOk, {16'h0, 8'd1, 2'b00, NodeId}, 1'b1, h);
  access("GROUP_MASK reset", 0, PktRead, 16'h8001, '0, '0, NodeOk, 32'h0, 1'b1, h);
  access("DELIN reset", 0, PktRead, 16'h8002, '0, '0, NodeOk, 32'h0000_0607, 1'b1, h);
  access("BRIDGE_TIMEOUT reset", 0, PktRead, 16'h8003, '0, '0, NodeOk, 32'h0000_0400, 1'b1, h);
  access("INSERT_LIMIT reset", 0, PktRead, 16'h8004, '0, '0, NodeOk, 32'h0000_0400, 1'b1, h);
  access("NODE_STATUS", 0, PktRead, 16'h8008, '0, '0, NodeOk, 32'h0000_0002, 1'b1, h);
  access("GROUP_MASK write", 0, PktWrite, 16'h8001, 32'h8000_0005, '0, NodeOk, '0, 1'b1, h);
  access("GROUP_MASK read", 1, PktRead, 16'h8001, '0, '0, NodeOk, 32'h8000_0005, 1'b1, h);
  access("INSERT_LIMIT write", 0, PktWrite, 16'h8004, 32'h0000_0300, '0, NodeOk, '0, 1'b1, h);
  access("INSERT_LIMIT read", 0, PktRead, 16'h8004, '0, '0, NodeOk, 32'h0000_0300, 1'b1, h);
  access("NODE_INFO write", 0, PktWrite, 16'h8000, 32'h1, '0, NodeBadReg, '0, 1'b1, h);
  access("HEC_ERRORS write", 0, PktWrite, 16'h8005, 32'h1, '0, NodeBadReg, '0, 1'b1, h);
  access("missing read", 0, PktRead, 16'h8009, '0, '0, NodeBadReg, '0, 1'b1, h);
  access("missing write", 0, PktWrite, 16'h8020, 32'h1, '0, NodeBadReg, '0, 1'b1, h);
  access("missing read FFFF", 1, PktRead, 16'hFFFF, '0, '0, NodeBadReg, '0, 1'b1, h);
  access("GROUP_MASK cas match", 0, PktCas, 16'h8001, 32'h8000_0005, 32'h0000_0006, NodeOk,
         32'h8000_0005, 1'b1, h);
  access("GROUP_MASK cas mismatch", 0, PktCas, 16'h8001, 32'h8000_0005, 32'h0000_0007,
         NodeCasMismatch, 32'h0000_0006, 1'b1, h);
  access("GROUP_MASK after cas", 1, PktRead, 16'h8001, '0, '0, NodeOk, 32'h0000_0006, 1'b1, h);
  access("RECORD[0]", 1, PktRead, 16'h8010, '0, '0, NodeOk, {23'h0, 1'b1, 1'b1, next_seq[0] - 7'd1},
         1'b1, h);
  access("BCAST_RECORD[2]", 1, PktRead, 16'h8016, '0, '0, NodeOk, 32'h0, 1'b1, h);
  access("CRC_ERRORS", 1, PktRead, 16'h8006, '0, '0, NodeOk, 32'h0, 1'b1, h);
  access("INSERT_DROPS", 1, PktRead, 16'h8007, '0, '0, NodeOk, 32'h0, 1'b1, h);

  // NODE_STATUS with two entries busy
  ack_min = 80;
  ack_max = 80;
  h = req_hdr(0, PktWrite, 16'h0200, 1'b0, next_seq[0]);
  next_seq[0]++;
  send_logged(h, 32'h0200_0200, '0);
  h = req_hdr(1, PktRead, 16'h0201, 1'b0, next_seq[1]);
  next_seq[1]++;
  send(build(h, '0));
  wait_cycles(64);
  local_read(2, 16'h8008, value);
  check(value == 32'h0000_0302, $sformatf("NODE_STATUS %08h with hosts 0 and 1 busy", value));
  ack_min = 0;
  ack_max = 3;
  wait_cycles(1200);
  access("NODE_STATUS idle", 2, PktRead, 16'h8008, '0, '0, NodeOk, 32'h0000_0002, 1'b1, h);
  finish_checks(1'b1);
endtask

// ===========================================================================
// Insertion and drain under load
// ===========================================================================

task automatic test_insert();
  hdr_t  h;
  hdr_t  held;
  obs_t  o;
  word_t value;
  word_t record;
  int    mark;

  sync_host(0, 7'd0, 7'd0, record);
  sync_host(1, 7'd0, 7'd0, record);
  sync_host(2, 7'd0, 7'd0, record);

  // Full load with one idle in eight packets
  fill_mode       = 1;
  fill_idle_every = 7;
  for (int round = 0; round < 12; round++) begin
    for (int host = 0; host < 3; host++) begin
      h = req_hdr(host, PktWrite, 16'(16'h0300 + 16 * host + round), 1'b0, next_seq[host]);
      next_seq[host]++;
      send_logged(h, 32'h0300_0000 + 256 * host + round, '0);
    end
    wait_cycles(200 + $urandom_range(100, 0));
  end
  wait_cycles(600);

  // Insertion limit: both PENDING answers pass first, then no idle and no
  // PENDING reaches the buffer after the first FINAL is inserted
  set_local(16'h8004, 32'd40);
  fill_mode       = 0;
  fill_idle_every = 0;
  wait_cycles(100);
  ack_min = 30;
  ack_max = 30;
  h = req_hdr(1, PktWrite, 16'h0340, 1'b0, next_seq[1]);
  next_seq[1]++;
  mark = observed.size();
  send_logged(h, 32'h0340_0340, '0);
  held = req_hdr(0, PktWrite, 16'h0341, 1'b0, next_seq[0]);
  next_seq[0]++;
  send_logged(held, 32'h0341_0341, '0);
  fill_mode = 1;
  expect_answer("write before the limit", h, mark, 1'b1, NodeOk, 1'b0, '0, 1'b1, o);
  check(o.inserted, "write before the limit not inserted");
  wait_cycles(400);
  foreach (exp_insert_valid[i]) begin
    if (exp_insert_valid[i] && (cycle - exp_insert_time[i] > 40 + 64)) begin
      exp_insert_valid[i] = 1'b0;
      m_insert_drops++;
    end
  end
  check(m_insert_drops == 1, "the held response was not due for a drop");
  fill_mode = 0;
  wait_cycles(200);
  check(writes_of('h341, 32'h0341_0341) == 1, "held write not applied");
  local_read(2, 16'h8007, value);
  check(value == 32'd1, $sformatf("INSERT_DROPS %0d after one drop", value));
  held.retry = 1'b1;
  mark = observed.size();
  send(build(held, {32'h0341_0341, 32'h0}));
  expect_answer("retry of a dropped response", held, mark, 1'b1, NodeOk, 1'b1, '0, 1'b1, o);
  check(!o.inserted, "retry of a dropped response not answered in place");
  set_local(16'h8004, 32'h400);
  ack_max = 3;
  check(inserts_seen > 30, $sformatf("only %0d insertions", inserts_seen));
  check(buffered_seen > 30, $sformatf("only %0d packets buffered", buffered_seen));
  finish_checks(1'b1);
endtask

// ===========================================================================
// Broadcast
// ===========================================================================

task automatic test_bcast();
  hdr_t  h;
  hdr_t  ack;
  obs_t  o;
  word_t record;
  word_t value;
  int    mark;
  int    accesses;

  sync_host(2, 7'd0, 7'd9, record);
  set_local(16'h8001, 32'h0000_0004);

  // Member applies and acknowledges
  h = make_hdr(KindBroadcast, 6'd2, 4'd7, 2'd2, PktWrite, 1'b0, 7'd10, 16'h0123);
  ack = h;
  ack.kind = KindResponse;
  ack.node = NodeId;
  mark = observed.size();
  send_logged(h, 32'h0000_ABCD, '0);
  expect_answer("broadcast acknowledgement", ack, mark, 1'b1, NodeOk, 1'b0, '0, 1'b1, o);
  check(o.inserted, "broadcast acknowledgement not inserted");
  wait_cycles(50);
  check(writes_of('h123, 32'h0000_ABCD) == 1, "broadcast not applied once");

  // Retry of the applied broadcast: acknowledged again, not written
  accesses = inst_accesses;
  h.retry   = 1'b1;
  ack.retry = 1'b1;
  mark = observed.size();
  send(build(h, {32'h0000_ABCD, 32'h0}));
  expect_answer("broadcast retry", ack, mark, 1'b1, NodeOk, 1'b0, '0, 1'b1, o);
  wait_cycles(100);
  check(inst_accesses == accesses, "broadcast retry reached the instrument");

  // Non-member records the broadcast and does not answer
  h = make_hdr(KindBroadcast, 6'd3, 4'd8, 2'd2, PktWrite, 1'b0, 7'd11, 16'h0124);
  send_logged(h, 32'h0000_1111, '0);
  wait_cycles(300);
  check(writes_of('h124, 32'h0000_1111) == 0, "non-member applied a broadcast");
  local_read(0, 16'h8016, value);
  check(value == 32'h0000_010B, $sformatf("BCAST_RECORD[2] %08h after a non-member broadcast",
                                          value));

  // Retry without a broadcast record: NO_RECORD acknowledgement
  h = make_hdr(KindBroadcast, 6'd2, 4'd9, 2'd1, PktWrite, 1'b1, 7'd3, 16'h0125);
  ack = h;
  ack.kind = KindResponse;
  ack.node = NodeId;
  mark = observed.size();
  send_logged(h, 32'h0000_2222, '0);
  expect_answer("broadcast retry without record", ack, mark, 1'b1, NodeNoRecord, 1'b0, '0, 1'b1,
                o);

  // Broadcast to a node-local register
  h = make_hdr(KindBroadcast, 6'd2, 4'd10, 2'd2, PktWrite, 1'b0, 7'd12, 16'h8004);
  ack = h;
  ack.kind = KindResponse;
  ack.node = NodeId;
  mark = observed.size();
  send(build(h, {32'h0000_0500, 32'h0}));
  expect_answer("broadcast to INSERT_LIMIT", ack, mark, 1'b1, NodeOk, 1'b0, '0, 1'b1, o);
  local_read(0, 16'h8004, value);
  check(value == 32'h0000_0500, $sformatf("INSERT_LIMIT %08h after a broadcast", value));

  // Wrap as a non-member, then the retry of the wrapped number as a member
  h = make_hdr(KindBroadcast, 6'd2, 4'd11, 2'd2, PktWrite, 1'b0, 7'd13, 16'h0126);
  mark = observed.size();
  send_logged(h, 32'h0126_0001, '0);
  ack = h;
  ack.kind = KindResponse;
  ack.node = NodeId;
  expect_answer("broadcast 13", ack, mark, 1'b1, NodeOk, 1'b0, '0, 1'b1, o);
  for (int i = 1; i <= 128; i++) begin
    h = make_hdr(KindBroadcast, 6'd3, 4'(i), 2'd2, PktWrite, 1'b0, 7'(13 + i), 16'h0127);
    send_logged(h, 32'h0127_0000 + i, '0);
  end
  wait_cycles(128 * 16 + 200);
  set_local(16'h8001, 32'h0000_0008);
  h = make_hdr(KindBroadcast, 6'd3, 4'd12, 2'd2, PktWrite, 1'b1, 7'd13, 16'h0126);
  ack = h;
  ack.kind = KindResponse;
  ack.node = NodeId;
  mark = observed.size();
  send_logged(h, 32'h0126_0002, '0);
  expect_answer("retry after a wrap as non-member", ack, mark, 1'b1, NodeOk, 1'b0, '0, 1'b1, o);
  wait_cycles(100);
  check(writes_of('h126, 32'h0126_0002) == 1, "retry after a wrap matched a stale record");
  for (int i = 1; i <= 128; i++) begin
    check(writes_of('h127, 32'h0127_0000 + i) == 0, "non-member applied a broadcast");
  end
  finish_checks(1'b1);
endtask

// ===========================================================================
// Delineation
// ===========================================================================

// Own reads with varying headers, so every packet is converted in SYNC
task automatic send_reads(int count);
  hdr_t h;
  for (int i = 0; i < count; i++) begin
    h = req_hdr(2, PktRead, 16'h8000, 1'b0, next_seq[2]);
    next_seq[2]++;
    send(build(h, '0));
  end
endtask

// Cycles from now until the next own conversion on the output
task automatic time_to_convert(int start, output int taken);
  int mark;
  int waited;
  mark   = observed.size();
  waited = 0;
  taken  = -1;
  while ((taken < 0) && (waited < 2000)) begin
    for (int i = mark; i < observed.size(); i++) begin
      if ((taken < 0) && !observed[i].inserted) begin
        taken = observed[i].cycle - Latency - start;
      end
    end
    @(negedge clk);
    waited++;
  end
endtask

task automatic garbage(int count);
  byte_t b;
  for (int i = 0; i < count; i++) begin
    b = 8'($urandom());
    if (b == {2'b01, NodeId}) begin
      b = 8'h00;
    end
    drive_q.push_back(b);
  end
endtask

task automatic test_delin();
  int         taken;
  int         start;
  int         limit;
  pkt_bytes_t p;
  limit = (6 + 1) * 16;

  // From HUNT after reset
  ring_reset(4);
  drive_q.delete();
  start = cycle + 1;
  send_reads(40);
  time_to_convert(start, taken);
  $display("NOTE    SYNC from HUNT: first conversion after %0d bytes", taken);
  check((taken >= 0) && (taken <= limit), $sformatf(
        "first conversion from HUNT after %0d bytes, limit %0d", taken, limit));
  wait_cycles(40 * 16);

  for (int burst = 0; burst < 6; burst++) begin
    drain(0);
    garbage(16 * 9 + $urandom_range(40, 1));
    @(negedge clk);
    start = cycle + drive_q.size();
    send_reads(40);
    time_to_convert(start, taken);
    $display("NOTE    garbage burst %0d: first conversion %0d bytes after its end", burst, taken);
    check((taken >= 0) && (taken <= limit), $sformatf(
          "garbage burst %0d: first conversion %0d bytes after its end, limit %0d", burst, taken,
          limit));
    wait_cycles(40 * 16);
  end

  // One dropped and one duplicated byte in a foreign packet
  for (int slip = 0; slip < 4; slip++) begin
    drain(0);
    p = foreign_pkt(0);
    for (int i = 0; i < 16; i++) begin
      if (i != 8) begin
        drive_q.push_back(byte_of(p, i));
      end else if (slip & 1) begin
        drive_q.push_back(byte_of(p, i));
        drive_q.push_back(byte_of(p, i));
      end
    end
    @(negedge clk);
    start = cycle + drive_q.size();
    send_reads(40);
    time_to_convert(start, taken);
    $display("NOTE    %s byte: first conversion %0d bytes after the slip",
             (slip & 1) ? "duplicated" : "dropped", taken);
    check((taken >= 0) && (taken <= limit), $sformatf(
          "%s byte: first conversion %0d bytes after the slip, limit %0d",
          (slip & 1) ? "duplicated" : "dropped", taken, limit));
    wait_cycles(40 * 16);
  end

  // DELTA of 2 and ALPHA of 3 from the register
  set_local(16'h8002, 32'h0000_0203);
  drain(0);
  garbage(16 * 5 + 3);
  @(negedge clk);
  start = cycle + drive_q.size();
  send_reads(20);
  time_to_convert(start, taken);
  check((taken >= 0) && (taken <= 3 * 16), $sformatf(
        "DELTA 2: first conversion %0d bytes after garbage, limit 48", taken));
  wait_cycles(30 * 16);
  finish_checks(1'b1);
endtask

// ===========================================================================
// Bridge timeout
// ===========================================================================

task automatic stalled_phase(string what, int phase);
  hdr_t h;
  hdr_t other;
  obs_t o;
  bit   found;
  int   mark;
  int   waited;
  word_t data;
  data = 32'hB000_0000 + phase;
  h = req_hdr(0, PktWrite, 16'(16'h0400 + phase), 1'b0, next_seq[0]);
  next_seq[0]++;
  if (phase == 0) begin
    @(negedge clk);
    inst_clock(1'b0);
  end else begin
    ack_min = 1000;
    ack_max = 1000;
  end
  mark = observed.size();
  send_logged(h, data, '0);
  expect_answer({what, ": PENDING"}, h, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  if (phase != 0) begin
    waited = 0;
    while (!inst_req && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    check(inst_req, {what, ": request never raised"});
    @(negedge clk);
    inst_clock(1'b0);
  end
  wait_cycles(300);

  // A write never raised has ended by now, one raised is still held
  wait_answer(h, mark, 1'b1, 1, o, found);
  if (phase == 0) begin
    check(found && (o.plain[62:59] == NodeBridgeTmo), {what, ": no BRIDGE_TIMEOUT while stopped"});
  end else begin
    check(!found, {what, ": raised write answered FINAL while stopped"});
  end

  // Other hosts are told the instrument domain is in reset
  other = req_hdr(1, PktWrite, 16'(16'h0410 + phase), 1'b0, next_seq[1]);
  next_seq[1]++;
  mark = observed.size();
  send_logged(other, 32'hB100_0000 + phase, '0);
  expect_answer({what, ": other host"}, other, mark, 1'b1, NodeInstReset, 1'b0, '0, 1'b1, o);
  h.retry = 1'b1;
  mark = observed.size();
  send_logged(h, data, '0);
  if (phase == 0) begin
    expect_answer({what, ": retry"}, h, mark, 1'b1, NodeBridgeTmo, 1'b1, '0, 1'b1, o);
  end else begin
    expect_answer({what, ": retry"}, h, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  end
  wait_cycles(100);
  ack_min = 0;
  ack_max = 2;
  @(negedge clk);
  inst_clock(1'b1);
  if (phase != 0) begin
    h.retry = 1'b0;
    wait_answer(h, 0, 1'b1, AnswerWait, o, found);
    check(found && (o.plain[62:59] == NodeOk), {what, ": no FINAL OK after the clock restarted"});
  end
  wait_cycles(200);
  check(writes_of(16'h0400 + phase, data) == (phase == 0 ? 0 : 1),
        $sformatf("%s: write applied %0d times", what, writes_of(16'h0400 + phase, data)));
  check(writes_of(16'h0410 + phase, 32'hB100_0000 + phase) == 0,
        {what, ": write answered INST_RESET applied"});
endtask

task automatic test_bridge();
  hdr_t  h;
  hdr_t  other;
  obs_t  o;
  word_t record;
  int    mark;
  int    later;
  int    waited;
  sync_host(0, 7'd0, 7'd0, record);
  sync_host(1, 7'd0, 7'd0, record);
  set_local(16'h8003, 32'd64);

  stalled_phase("clock stopped before the hand-over", 0);
  access("write after a bridge timeout", 1, PktWrite, 16'h0420, 32'hB200_0000, '0, NodeOk, '0,
         1'b1, h);
  stalled_phase("clock stopped after inst_req_o rose", 1);
  access("write after a stopped access", 1, PktWrite, 16'h0421, 32'hB200_0001, '0, NodeOk, '0,
         1'b1, h);

  // Clock stopped in the acknowledge cycle: the outcome is the access's own
  ack_min = 5;
  ack_max = 5;
  h = req_hdr(0, PktWrite, 16'h0430, 1'b0, next_seq[0]);
  next_seq[0]++;
  mark = observed.size();
  send_logged(h, 32'hB300_0000, '0);
  waited = 0;
  while (!(inst_req && inst_ack) && (waited < 1000)) begin
    @(posedge inst_clk);
    waited++;
  end
  #1;
  inst_clock(1'b0);
  wait_cycles(400);
  ack_min = 0;
  ack_max = 2;
  @(negedge clk);
  inst_clock(1'b1);
  wait_answer(h, mark, 1'b1, AnswerWait, o, waited);
  check(waited == 1 && o.plain[62:59] == NodeOk, "write stopped in its acknowledge: not OK");
  wait_cycles(200);
  check(writes_of('h430, 32'hB300_0000) == 1, "write stopped in its acknowledge: not applied once");

  // A slow instrument past the timeout stalls the bridge: other hosts are
  // told STALLED, a retry of the access PENDING, and the access completes
  ack_min = 100;
  ack_max = 100;
  h = req_hdr(0, PktWrite, 16'h0440, 1'b0, next_seq[0]);
  next_seq[0]++;
  mark = observed.size();
  send_logged(h, 32'hB400_0000, '0);
  expect_answer("slow write: PENDING", h, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  wait_cycles(150);
  other = req_hdr(1, PktWrite, 16'h0441, 1'b0, next_seq[1]);
  next_seq[1]++;
  later = observed.size();
  send_logged(other, 32'hB410_0000, '0);
  expect_answer("slow write: other host", other, later, 1'b1, NodeStalled, 1'b0, '0, 1'b1, o);
  h.retry = 1'b1;
  later = observed.size();
  send_logged(h, 32'hB400_0000, '0);
  expect_answer("slow write: retry", h, later, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  h.retry = 1'b0;
  wait_answer(h, mark, 1'b1, AnswerWait, o, waited);
  check(waited == 1 && o.plain[62:59] == NodeOk, "slow write past the timeout: not OK");
  ack_min = 0;
  ack_max = 3;
  wait_cycles(200);
  check(writes_of('h440, 32'hB400_0000) == 1, "slow write past the timeout: not applied once");
  check(writes_of('h441, 32'hB410_0000) == 0, "write answered STALLED applied");
  finish_checks(1'b1);
endtask

// ===========================================================================
// Resets in mid-traffic
// ===========================================================================

task automatic traffic(int count);
  hdr_t h;
  int   host;
  for (int i = 0; i < count; i++) begin
    host = $urandom_range(2, 0);
    h = req_hdr(host, PktWrite, 16'(16'h0500 + $urandom_range(15, 0)), 1'b0, next_seq[host]);
    next_seq[host]++;
    send_logged(h, $urandom(), '0);
    send(foreign_pkt($urandom_range(2, 0)));
  end
endtask

task automatic test_reset();
  hdr_t  h;
  obs_t  o;
  word_t record;
  int    mark;
  int    rest;
  for (int host = 0; host < 3; host++) begin
    sync_host(host, 7'd0, 7'd0, record);
  end
  ack_min = 10;
  ack_max = 30;

  // Ring side alone, with an access in the first cycle after it ends
  fill_mode = 2;
  traffic(10);
  wait_cycles(100 + $urandom_range(60, 0));
  ring_reset(20);
  drive_q.delete();
  h = req_hdr(0, PktWrite, 16'h0510, 1'b0, 7'd1);
  send_logged(h, 32'h0510_0510, '0);
  fill_mode = 0;
  wait_sync();
  check(writes_of('h510, 32'h0510_0510) == 0, "request in HUNT applied");
  for (int host = 0; host < 3; host++) begin
    sync_host(host, 7'd0, 7'd0, record);
  end
  access("write after a ring-side reset", 0, PktWrite, 16'h0511, 32'h0511_0511, '0, NodeOk, '0,
         1'b1, h);

  // Instrument side alone, with an access at its release
  fill_mode = 2;
  traffic(10);
  wait_cycles(60 + $urandom_range(60, 0));
  @(negedge clk);
  inst_reset(1'b0);
  traffic(4);
  wait_cycles(300);
  drain_queued(rest);
  h = req_hdr(1, PktWrite, 16'h0520, 1'b0, next_seq[1]);
  next_seq[1]++;
  mark = observed.size();
  send_logged(h, 32'h0520_0520, '0);
  wait_cycles(rest + 5);
  inst_reset(1'b1);
  wait_answer(h, mark, 1'b1, AnswerWait, o, mark);
  check(mark == 1, "request at the instrument reset release: no FINAL");
  fill_mode = 0;
  wait_cycles(600);
  access("write after an instrument reset", 2, PktWrite, 16'h0521, 32'h0521_0521, '0, NodeOk, '0,
         1'b1, h);
  ack_min = 0;
  ack_max = 3;
  finish_checks(1'b1);
endtask

// ===========================================================================
// Random traffic
// ===========================================================================

task automatic random_host(int host, int count);
  hdr_t       h;
  obs_t       o;
  bit         found;
  int         mark;
  int         choice;
  pkt_op_e    op;
  reg_addr_t  addr;
  word_t      word0;
  word_t      word1;
  pkt_bytes_t p;
  for (int n = 0; n < count; n++) begin
    choice = $urandom_range(99, 0);
    if (choice < 40) begin
      op = PktWrite;
    end else if (choice < 65) begin
      op = PktRead;
    end else if (choice < 85) begin
      op = PktCas;
    end else begin
      op = PktRead;
    end
    addr  = (choice >= 85) ? 16'(16'h8000 + $urandom_range(6, 0)) :
        16'(16'h0600 + $urandom_range(7, 0));
    word0 = (op == PktCas) ? inst_value(int'(addr[14:0])) ^ (($urandom_range(3, 0) == 0) ? 1 : 0) :
        $urandom();
    word1 = (op == PktCas) ? $urandom() : 32'h0;
    if (op == PktRead) begin
      word0 = '0;
    end
    h = req_hdr(host, op, addr, 1'b0, next_seq[host]);
    next_seq[host]++;
    for (int attempt = 0; attempt < 6; attempt++) begin
      if (attempt != 0) begin
        h.retry = 1'b1;
        h.tag   = h.tag + 4'd1;
      end
      p = build(h, {word0, word1});
      if ($urandom_range(9, 0) == 0) begin
        p = flip_byte(p, $urandom_range(15, 1), 8'(1 << $urandom_range(7, 0)));
      end
      if ((op == PktWrite) && !addr[15]) begin
        sent_writes.push_back('{h, word0, 1'b0});
      end
      mark = observed.size();
      send(p);
      wait_answer(h, mark, 1'b1, 600 + $urandom_range(400, 0), o, found);
      if (found && o.crc_ok) begin
        if ((o.plain[62:59] == NodeNoRecord) || (o.plain[62:59] == NodeBusy)) begin
          // A sync op restarts the pair
          sync_host(host, 7'($urandom()), 7'd0, word0);
        end
        break;
      end
    end
    wait_cycles($urandom_range(60, 0));
  end
endtask

task automatic test_random();
  word_t record;
  int    count;
  count = 60;
  void'($value$plusargs("COUNT=%d", count));
  for (int host = 0; host < 3; host++) begin
    sync_host(host, 7'($urandom()), 7'd0, record);
  end
  fill_mode       = 2;
  fill_idle_every = 3;
  ack_min         = 0;
  ack_max         = 20;
  fork
    random_host(0, count);
    random_host(1, count);
    random_host(2, count);
  join
  ack_max = 3;
  $display("NOTE    random: %0d instrument accesses, %0d writes logged", inst_accesses,
           write_log.size());
  finish_checks(1'b1);
endtask

// ===========================================================================
// Protocol model findings
// ===========================================================================

// Holds a write of the host on the instrument port, its clock stopped
task automatic hold_write(string what, int host, reg_addr_t addr, word_t data, output hdr_t h);
  obs_t o;
  int   mark;
  int   waited;
  ack_min = 1000;
  ack_max = 1000;
  h = req_hdr(host, PktWrite, addr, 1'b0, next_seq[host]);
  next_seq[host]++;
  mark = observed.size();
  send_logged(h, data, '0);
  expect_answer({what, ": PENDING"}, h, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  waited = 0;
  while (!held_valid && (waited < 2000)) begin
    @(negedge clk);
    waited++;
  end
  check(held_valid, {what, ": access never raised"});
  @(negedge clk);
  inst_clock(1'b0);
endtask

// The held access is acknowledged on the first edges after the restart
task automatic restart_clock();
  ack_min   = 0;
  ack_max   = 2;
  inst_wait = 1;
  @(negedge clk);
  inst_clock(1'b1);
endtask

// Sends an attempt and expects it queued and answered FINAL, not replayed
task automatic expect_queued(string what, hdr_t h, word_t word0, word_t word1, logic [3:0] code,
                             word_t data, bit check_data);
  obs_t o;
  bit   found;
  int   mark;
  mark = observed.size();
  send_logged(h, word0, word1);
  expect_answer({what, ": first answer"}, h, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  wait_answer(h, mark, 1'b1, AnswerWait, o, found);
  check(found, {what, ": no FINAL"});
  if (found) begin
    check(o.plain[62:59] == code, $sformatf("%s: code %0d, expected %0d", what, o.plain[62:59],
                                            code));
    check(!o.plain[57], {what, ": answered from the cache"});
    if (check_data) begin
      check(o.plain[47:16] == data, $sformatf("%s: data %08h, expected %08h", what,
                                              o.plain[47:16], data));
    end
  end
endtask

task automatic expect_record(string what, int host, bit valid, bit done, seq_t seq);
  word_t value;
  local_read(2, 16'(16'h8010 + host), value);
  check(value == {23'h0, valid, done, seq}, $sformatf("%s: RECORD[%0d] %08h, expected %08h", what,
                                                      host, value, {23'h0, valid, done, seq}));
endtask

// Rule 4 replays only when sequence number, op and register all match
task automatic test_m3();
  hdr_t  h;
  hdr_t  w;
  obs_t  o;
  word_t record;
  word_t value;
  int    mark;
  int    accesses;
  sync_host(0, 7'd10, 7'd0, record);

  // Read done with seq s, then a write retry with s to that register
  inst_regs['h710] = 32'h7100_0001;
  access("read 0710", 0, PktRead, 16'h0710, '0, '0, NodeOk, 32'h7100_0001, 1'b1, h);
  w       = h;
  w.op    = PktWrite;
  w.retry = 1'b1;
  w.tag   = w.tag + 4'd1;
  expect_queued("write retry on the number of a read", w, 32'h7100_0002, '0, NodeOk, '0, 1'b1);
  wait_cycles(50);
  check(writes_of('h710, 32'h7100_0002) == 1, "write retry on the number of a read: not applied once");
  expect_record("write retry on the number of a read", 0, 1'b1, 1'b1, w.seq);

  // Write done, then a retry with its number to another register
  access("write 0711", 0, PktWrite, 16'h0711, 32'h7110_0001, '0, NodeOk, '0, 1'b1, h);
  w       = h;
  w.addr  = 16'h0712;
  w.retry = 1'b1;
  w.tag   = w.tag + 4'd1;
  expect_queued("retry on the number of a write to another register", w, 32'h7120_0001, '0, NodeOk,
                '0, 1'b1);
  wait_cycles(50);
  check(writes_of('h712, 32'h7120_0001) == 1, "retry to another register: not applied once");
  check(writes_of('h711, 32'h7110_0001) == 1, "write 0711: not applied once");

  // Write done, then a compare-and-write retry with its number
  access("write 0713", 0, PktWrite, 16'h0713, 32'h7130_0001, '0, NodeOk, '0, 1'b1, h);
  w       = h;
  w.op    = PktCas;
  w.retry = 1'b1;
  w.tag   = w.tag + 4'd1;
  expect_queued("compare-and-write retry on the number of a write", w, 32'h7130_0001,
                32'h7130_0002, NodeOk, 32'h7130_0001, 1'b1);
  wait_cycles(50);
  check(inst_value('h713) == 32'h7130_0002, "compare-and-write retry: not applied");

  // Node-local read done, then a write retry with its number
  access("GROUP_MASK read", 0, PktRead, 16'h8001, '0, '0, NodeOk, 32'h0, 1'b1, h);
  w       = h;
  w.op    = PktWrite;
  w.retry = 1'b1;
  w.tag   = w.tag + 4'd1;
  mark = observed.size();
  send(build(w, {32'h0000_0100, 32'h0}));
  expect_answer("GROUP_MASK write retry on the number of a read", w, mark, 1'b1, NodeOk, 1'b0, '0,
                1'b1, o);
  local_read(2, 16'h8001, value);
  check(value == 32'h0000_0100, $sformatf("GROUP_MASK %08h after the write retry", value));
  set_local(16'h8001, 32'h0);

  // The same op and register is still replayed
  access("write 0714", 0, PktWrite, 16'h0714, 32'h7140_0001, '0, NodeOk, '0, 1'b1, h);
  accesses = inst_accesses;
  h.retry  = 1'b1;
  h.tag    = h.tag + 4'd1;
  mark = observed.size();
  send_logged(h, 32'h7140_0001, '0);
  expect_answer("retry of the same request", h, mark, 1'b1, NodeOk, 1'b1, '0, 1'b1, o);
  wait_cycles(100);
  check(inst_accesses == accesses, "retry of the same request reached the instrument");
  finish_checks(1'b1);
endtask

// An access that completes after the record moved on leaves it alone
task automatic test_m5();
  hdr_t  held;
  hdr_t  h;
  obs_t  o;
  word_t record;
  bit    found;
  int    mark;
  sync_host(0, 7'd30, 7'd0, record);
  hold_write("M-5 held write", 0, 16'h0720, 32'h7200_0001, held);
  wait_cycles(100);

  // The next request of the host is refused and moves the record
  access("write behind the held access", 0, PktWrite, 16'h0721, 32'h7210_0001, '0, NodeBusy, '0,
         1'b1, h);
  expect_record("after BUSY", 0, 1'b1, 1'b1, h.seq);

  restart_clock();
  wait_answer(held, 0, 1'b1, AnswerWait, o, found);
  check(found, "held write: no FINAL after the clock restarted");
  check(!found || (o.plain[62:59] == NodeOk), "held write: FINAL not OK");
  wait_cycles(100);
  check(writes_of('h720, 32'h7200_0001) == 1, "held write: not applied once");
  expect_record("after the held access completed", 0, 1'b1, 1'b1, h.seq);

  // The retry of the refused request gets its refusal back
  h.retry = 1'b1;
  h.tag   = h.tag + 4'd1;
  mark = observed.size();
  send_logged(h, 32'h7210_0001, '0);
  expect_answer("retry of the request answered BUSY", h, mark, 1'b1, NodeBusy, 1'b1, '0, 1'b1, o);
  wait_cycles(200);
  check(writes_of('h721, 32'h7210_0001) == 0, "write answered BUSY applied");
  ack_max = 3;
  finish_checks(1'b1);
endtask

// A FINAL refusal is replayed to a retry of the same request
task automatic test_m6();
  hdr_t  held;
  hdr_t  h;
  hdr_t  slow;
  obs_t  o;
  word_t record;
  word_t value;
  bit    found;
  int    mark;
  sync_host(0, 7'd50, 7'd0, record);
  sync_host(1, 7'd60, 7'd0, record);
  set_local(16'h8003, 32'd64);

  // STALLED by a slow instrument, with the retry arriving after the bridge
  // recovered
  ack_min = 1000;
  ack_max = 1000;
  held = req_hdr(1, PktWrite, 16'h0730, 1'b0, next_seq[1]);
  next_seq[1]++;
  mark = observed.size();
  send_logged(held, 32'h7300_0001, '0);
  expect_answer("M-6 slow write: PENDING", held, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  wait_cycles(300);
  access("write during a stall", 0, PktWrite, 16'h0731, 32'h7310_0001, '0, NodeStalled, '0, 1'b1,
         h);
  expect_record("after STALLED", 0, 1'b1, 1'b1, h.seq);
  ack_min   = 0;
  ack_max   = 2;
  inst_wait = 1;
  wait_answer(held, 0, 1'b1, AnswerWait, o, found);
  check(found && (o.plain[62:59] == NodeOk), "slow write of host 1: no FINAL OK");
  wait_cycles(200);
  local_read(2, 16'h8008, value);
  check(!value[4], $sformatf("NODE_STATUS %08h: bridge still stalled", value));
  h.retry = 1'b1;
  h.tag   = h.tag + 4'd1;
  mark = observed.size();
  send_logged(h, 32'h7310_0001, '0);
  expect_answer("retry of the write answered STALLED", h, mark, 1'b1, NodeStalled, 1'b1, '0, 1'b1,
                o);
  wait_cycles(200);
  check(writes_of('h731, 32'h7310_0001) == 0, "write answered STALLED applied");

  // BUSY, retried while the other access runs and after it completed
  ack_min = 150;
  ack_max = 150;
  slow = req_hdr(0, PktWrite, 16'h0732, 1'b0, next_seq[0]);
  next_seq[0]++;
  mark = observed.size();
  send_logged(slow, 32'h7320_0001, '0);
  expect_answer("slow write", slow, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  access("write behind the slow write", 0, PktWrite, 16'h0733, 32'h7330_0001, '0, NodeBusy, '0,
         1'b1, h);
  h.retry = 1'b1;
  h.tag   = h.tag + 4'd1;
  mark = observed.size();
  send_logged(h, 32'h7330_0001, '0);
  expect_answer("retry of BUSY while the slow write runs", h, mark, 1'b1, NodeBusy, 1'b1, '0, 1'b1,
                o);
  wait_answer(slow, 0, 1'b1, AnswerWait, o, found);
  check(found && (o.plain[62:59] == NodeOk), "slow write: no FINAL OK");
  ack_min = 0;
  ack_max = 3;
  wait_cycles(100);
  h.tag = h.tag + 4'd1;
  mark = observed.size();
  send_logged(h, 32'h7330_0001, '0);
  expect_answer("retry of BUSY after the slow write", h, mark, 1'b1, NodeBusy, 1'b1, '0, 1'b1, o);
  wait_cycles(200);
  check(writes_of('h733, 32'h7330_0001) == 0, "write answered BUSY applied");
  check(writes_of('h732, 32'h7320_0001) == 1, "slow write: not applied once");

  // INST_RESET, retried after the instrument left reset
  @(negedge clk);
  inst_reset(1'b0);
  wait_cycles(150);
  access("write during an instrument reset", 0, PktWrite, 16'h0734, 32'h7340_0001, '0,
         NodeInstReset, '0, 1'b1, h);
  @(negedge clk);
  inst_reset(1'b1);
  wait_cycles(300);
  h.retry = 1'b1;
  h.tag   = h.tag + 4'd1;
  mark = observed.size();
  send_logged(h, 32'h7340_0001, '0);
  expect_answer("retry of the write answered INST_RESET", h, mark, 1'b1, NodeInstReset, 1'b1, '0,
                1'b1, o);
  wait_cycles(200);
  check(writes_of('h734, 32'h7340_0001) == 0, "write answered INST_RESET applied");
  finish_checks(1'b1);
endtask

// Holds the insertion buffer occupied: requests to other nodes only, and a
// node-local compare-and-write whose FINAL is inserted
task automatic occupy_buffer(word_t expected, word_t value);
  hdr_t h;
  fill_mode       = 1;
  fill_idle_every = 0;
  wait_cycles(48);
  access("GROUP_MASK compare-and-write", 1, PktCas, 16'h8001, expected, value, NodeOk, expected,
         1'b1, h);
  wait_cycles(32);
endtask

function automatic int finals_of(hdr_t header, int from);
  int count;
  count = 0;
  for (int i = from; i < observed.size(); i++) begin
    if (same_request(observed[i].header, header) && observed[i].plain[63]) begin
      count++;
    end
  end
  return count;
endfunction

// A sync op waits for the host's entry and drops its waiting response
task automatic test_m7();
  hdr_t  held;
  hdr_t  sync;
  hdr_t  h;
  hdr_t  ack;
  obs_t  o;
  word_t record;
  word_t value;
  bit    found;
  int    mark;
  seq_t  last;
  sync_host(0, 7'd40, 7'd5, record);
  sync_host(1, 7'd0, 7'd0, record);
  sync_host(2, 7'd0, 7'd9, record);
  set_local(16'h8004, 32'h0000_FFFF);

  // Unicast write held on a stopped clock
  hold_write("M-7 held write", 0, 16'h0740, 32'h7400_0001, held);
  wait_cycles(100);
  sync = req_hdr(0, PktSync, 16'd20, 1'b0, 7'd100);
  mark = observed.size();
  send(build(sync, '0));
  expect_answer("sync op with the entry held", sync, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  sync.retry = 1'b1;
  mark = observed.size();
  send(build(sync, '0));
  expect_answer("sync op retry with the entry held", sync, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);

  // The access ends while its FINAL cannot be inserted
  occupy_buffer(32'h0, 32'h0000_0004);
  restart_clock();
  wait_cycles(300);
  check(writes_of('h740, 32'h7400_0001) == 1, "held write: not applied once");
  check(finals_of(held, 0) == 0, "held write: FINAL inserted while the buffer was occupied");

  sync.tag = sync.tag + 4'd1;
  mark = observed.size();
  send(build(sync, '0));
  expect_answer("sync op after the access ended", sync, mark, 1'b1, NodeOk, 1'b0,
                {23'h0, 1'b1, 1'b1, held.seq}, 1'b1, o);
  fill_mode = 0;
  wait_cycles(600);
  check(finals_of(held, 0) == 0, "held write: stale FINAL inserted after the sync op");
  local_read(2, 16'h8014, value);
  check(value == 32'h0000_0114, $sformatf("BCAST_RECORD[0] %08h after the sync op", value));
  next_seq[0] = held.seq + 7'd1;
  access("write after the sync op", 0, PktWrite, 16'h0741, 32'h7410_0001, '0, NodeOk, '0, 1'b1, h);

  // Broadcast write held on a stopped clock, then the sync op restarts its number
  last     = next_seq[2] - 7'd1;
  ack_min  = 1000;
  ack_max  = 1000;
  h        = make_hdr(KindBroadcast, 6'd2, 4'd5, 2'd2, PktWrite, 1'b0, 7'd10, 16'h0750);
  ack      = h;
  ack.kind = KindResponse;
  ack.node = NodeId;
  send_logged(h, 32'h7500_0001, '0);
  mark = 0;
  while (!held_valid && (mark < 2000)) begin
    @(negedge clk);
    mark++;
  end
  check(held_valid, "held broadcast: access never raised");
  @(negedge clk);
  inst_clock(1'b0);
  wait_cycles(100);
  sync = req_hdr(2, PktSync, 16'd10, 1'b0, 7'd70);
  mark = observed.size();
  send(build(sync, '0));
  expect_answer("sync op with a broadcast held", sync, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);

  occupy_buffer(32'h0000_0004, 32'h0000_0004);
  restart_clock();
  wait_cycles(300);
  check(writes_of('h750, 32'h7500_0001) == 1, "held broadcast: not applied once");
  check(finals_of(ack, 0) == 0, "held broadcast: acknowledged while the buffer was occupied");
  sync.retry = 1'b1;
  mark = observed.size();
  send(build(sync, '0));
  expect_answer("sync op after the broadcast ended", sync, mark, 1'b1, NodeOk, 1'b0,
                {23'h0, 1'b1, 1'b1, last}, 1'b1, o);
  fill_mode = 0;
  wait_cycles(600);
  check(finals_of(ack, 0) == 0, "held broadcast: stale acknowledgement after the sync op");
  local_read(0, 16'h8016, value);
  check(value == 32'h0000_010A, $sformatf("BCAST_RECORD[2] %08h after the sync op", value));

  // A retry of broadcast 10 is a new write now
  h.retry  = 1'b1;
  h.tag    = 4'd6;
  ack      = h;
  ack.kind = KindResponse;
  ack.node = NodeId;
  mark = observed.size();
  send_logged(h, 32'h7500_0002, '0);
  expect_answer("broadcast 10 after the sync op", ack, mark, 1'b1, NodeOk, 1'b0, '0, 1'b1, o);
  wait_cycles(100);
  check(writes_of('h750, 32'h7500_0002) == 1, "broadcast 10 after the sync op: not applied once");
  ack_max = 3;
  finish_checks(1'b1);
endtask

// ===========================================================================
// Instrument clock stopped with a write in the synchronizer
// ===========================================================================

// The write is handed over and its clock stops 20 cycles after the request's
// last byte, before the raise. It ends with BRIDGE_TIMEOUT while the clock
// stays stopped, the node reports the instrument domain in reset, and its
// host reaches the node again. The write is never applied.
task automatic test_clock_stop();
  localparam word_t Data = 32'h5700_0005;
  hdr_t  h;
  hdr_t  other;
  obs_t  pending;
  obs_t  o;
  word_t record;
  word_t value;
  bit    found;
  int    mark;
  int    ahead;
  int    accesses;
  sync_host(0, 7'd4, 7'd0, record);
  sync_host(1, 7'd0, 7'd0, record);
  sync_host(2, 7'd0, 7'd0, record);
  check(next_seq[0] == 7'd5, $sformatf("host 0 continues with %0d, expected 5", next_seq[0]));
  ack_min  = 0;
  ack_max  = 2;
  accesses = inst_accesses;

  // Write of host 0, sequence 5, to register 0x0010
  h = req_hdr(0, PktWrite, 16'h0010, 1'b0, next_seq[0]);
  next_seq[0]++;
  ahead = drive_q.size();
  mark  = observed.size();
  send_logged(h, Data, '0);
  wait_cycles(ahead + 16 + 20);
  check(!inst_req && (inst_accesses == accesses), "write raised before its clock stopped");
  inst_clock(1'b0);
  expect_answer("stopped write: first answer", h, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, pending);

  // Ended within BRIDGE_TIMEOUT and 64 cycles of the hand-over, which follows
  // the request's 16 bytes, and one packet more to reach an insertion point
  wait_answer(h, mark, 1'b1, 1024 + 64 + 32 + 64, o, found);
  check(found, "stopped write: no FINAL with the clock stopped");
  if (found) begin
    $display("NOTE    stopped write ended %0d cycles after its request", o.cycle - pending.cycle);
    check(o.plain[62:59] == NodeBridgeTmo, $sformatf("stopped write: code %0d, expected %0d",
                                                     o.plain[62:59], NodeBridgeTmo));
    check(o.cycle - pending.cycle <= 16 + 1024 + 64 + 16, $sformatf(
          "stopped write: FINAL %0d cycles after the request", o.cycle - pending.cycle));
  end

  // Idle packets, then other hosts see the instrument domain in reset
  wait_cycles(4000);
  other = req_hdr(1, PktRead, 16'h0020, 1'b0, next_seq[1]);
  next_seq[1]++;
  mark = observed.size();
  send(build(other, '0));
  expect_answer("read of host 1", other, mark, 1'b1, NodeInstReset, 1'b0, '0, 1'b1, o);
  local_read(2, 16'h8008, value);
  check(value == {21'h0, 3'b000, 2'b00, 1'b1, 1'b0, 2'b00, 2'(DelinSync)}, $sformatf(
        "NODE_STATUS %08h with the clock stopped", value));

  // Host 0 reaches the node: the retry is replayed, a sync op finds the
  // write done, and a node-local read is answered at once
  h.retry = 1'b1;
  h.tag   = h.tag + 4'd1;
  mark = observed.size();
  send_logged(h, Data, '0);
  expect_answer("retry of the stopped write", h, mark, 1'b1, NodeBridgeTmo, 1'b1, '0, 1'b1, o);
  sync_host(0, 7'd20, 7'd0, record);
  check(record[8:0] == {1'b1, 1'b1, 7'd5}, $sformatf("record of host 0 %03h in the sync op",
                                                   record[8:0]));
  local_read(0, 16'h8000, value);
  check(value == {16'h0, 8'd1, 2'b00, NodeId}, $sformatf("NODE_INFO %08h for host 0", value));

  // The clock runs again, and the write is never applied
  @(negedge clk);
  inst_clock(1'b1);
  wait_cycles(300);
  check(writes_of('h10, Data) == 0, "stopped write applied after the clock restarted");
  check(inst_accesses == accesses, "instrument access after the clock restarted");
  access("write after the clock restarted", 1, PktWrite, 16'h0021, 32'h5710_0001, '0, NodeOk, '0,
         1'b1, h);
  local_read(2, 16'h8008, value);
  check(!value[5] && !value[4], $sformatf("NODE_STATUS %08h after the clock restarted", value));

  // A write queued behind the stopped one ends with INST_RESET with the clock
  // stopped
  set_local(16'h8003, 32'd200);
  h = req_hdr(0, PktWrite, 16'h0011, 1'b0, next_seq[0]);
  next_seq[0]++;
  other = req_hdr(1, PktWrite, 16'h0022, 1'b0, next_seq[1]);
  next_seq[1]++;
  ahead = drive_q.size();
  mark  = observed.size();
  send_logged(h, 32'h5700_0011, '0);
  send_logged(other, 32'h5710_0022, '0);
  wait_cycles(ahead + 16 + 20);
  check(!inst_req && (inst_accesses == accesses + 1), "second write raised before its clock stopped");
  inst_clock(1'b0);
  expect_answer("queued write: first answer", other, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
  wait_answer(h, mark, 1'b1, 200 + 64 + 32 + 64, o, found);
  check(found && (o.plain[62:59] == NodeBridgeTmo), "second stopped write: no BRIDGE_TIMEOUT");
  expect_answer("queued write", other, mark, 1'b1, NodeInstReset, 1'b0, '0, 1'b1, o);
  wait_cycles(200);
  @(negedge clk);
  inst_clock(1'b1);
  wait_cycles(300);
  check(inst_accesses == accesses + 1, "instrument access after the clock restarted again");
  finish_checks(1'b1);
endtask

// ===========================================================================
// Entries queued behind an access when the clock stops
// ===========================================================================

localparam int QueueStopSeen = 64;
localparam int QueueInsertWait = 96;

// Sends a write of the host and expects it queued
task automatic queue_write(string what, int host, reg_addr_t addr, word_t data, output hdr_t h,
                           output int mark);
  obs_t o;
  h = req_hdr(host, PktWrite, addr, 1'b0, next_seq[host]);
  next_seq[host]++;
  mark = observed.size();
  send_logged(h, data, '0);
  expect_answer({what, ": PENDING"}, h, mark, 1'b0, NodeOk, 1'b0, '0, 1'b1, o);
endtask

// Expects a queued write ended with INST_RESET within the time to see the
// stop and to insert the answer
task automatic expect_dropped(string what, hdr_t h, int mark, int stopped);
  obs_t o;
  bit   found;
  wait_answer(h, mark, 1'b1, QueueStopSeen + QueueInsertWait, o, found);
  check(found, {what, ": no FINAL with the clock stopped"});
  if (found) begin
    check(o.plain[62:59] == NodeInstReset, $sformatf("%s: code %0d, expected %0d", what,
                                                     o.plain[62:59], NodeInstReset));
    $display("NOTE    %s ended %0d cycles after the clock stopped", what, o.cycle - stopped);
  end
endtask

// Writes of hosts 1 and 2 are queued behind a write of host 0 that the
// instrument holds, and the clock stops. The queued writes end with
// INST_RESET while the clock stays stopped, and the held write completes once
// it runs. Then the same with host 0's write not yet raised, which ends with
// BRIDGE_TIMEOUT. No queued write is ever applied.
task automatic test_stop_queue();
  localparam word_t Held = 32'h5800_0030;
  hdr_t  h;
  hdr_t  behind[3];
  int    marks[3];
  obs_t  o;
  word_t record;
  bit    found;
  int    mark;
  int    stopped;
  int    ahead;
  int    accesses;
  sync_host(0, 7'd0, 7'd0, record);
  sync_host(1, 7'd0, 7'd0, record);
  sync_host(2, 7'd0, 7'd0, record);

  // Held write of host 0, raised, and two writes queued behind it
  ack_min = 1000;
  ack_max = 1000;
  queue_write("held write", 0, 16'h0030, Held, h, mark);
  while (!held_valid && (cycle < 1_000_000)) begin
    @(negedge clk);
  end
  check(held_valid, "held write: never raised");
  for (int k = 1; k < 3; k++) begin
    queue_write($sformatf("write of host %0d behind the held one", k), k, reg_addr_t'(16'h0030 + k),
                32'h5800_0030 + k, behind[k], marks[k]);
  end
  check(held_valid, "held write: acknowledged before the clock stopped");
  accesses = inst_accesses;
  @(negedge clk);
  inst_clock(1'b0);
  stopped = cycle;
  for (int k = 1; k < 3; k++) begin
    expect_dropped($sformatf("write of host %0d behind the held one", k), behind[k], marks[k],
                   stopped);
  end

  // A retry of a dropped write is replayed from the record
  behind[1].retry = 1'b1;
  behind[1].tag   = behind[1].tag + 4'd1;
  mark = observed.size();
  send_logged(behind[1], 32'h5800_0031, '0);
  expect_answer("retry of a dropped write", behind[1], mark, 1'b1, NodeInstReset, 1'b1, '0, 1'b1, o);

  // The held write is neither answered nor dropped past its timeout
  wait_cycles(1024 + 2 * QueueStopSeen);
  check(held_valid && inst_req, "held write dropped with the clock stopped");
  wait_answer(h, 0, 1'b1, 1, o, found);
  check(!found, "held write answered FINAL with the clock stopped");
  restart_clock();
  expect_answer("held write", h, 0, 1'b1, NodeOk, 1'b0, '0, 1'b1, o);
  wait_cycles(300);
  check(inst_accesses == accesses + 1, "instrument access other than the held write");
  check(writes_of('h30, Held) == 1, "held write not applied once");

  // Host 0's write not yet raised when the clock stops, host 1's queued
  // behind it. The first ends with BRIDGE_TIMEOUT and the second with
  // INST_RESET, both with the clock stopped.
  set_local(16'h8003, 32'd200);
  h = req_hdr(0, PktWrite, 16'h0033, 1'b0, next_seq[0]);
  next_seq[0]++;
  behind[1] = req_hdr(1, PktWrite, 16'h0034, 1'b0, next_seq[1]);
  next_seq[1]++;
  accesses = inst_accesses;
  ahead    = drive_q.size();
  mark     = observed.size();
  send_logged(h, 32'h5800_0033, '0);
  send_logged(behind[1], 32'h5800_0034, '0);
  wait_cycles(ahead + 16 + 20);
  check(!inst_req && (inst_accesses == accesses), "write raised before its clock stopped");
  inst_clock(1'b0);
  stopped = cycle;
  wait_answer(h, mark, 1'b1, 200 + QueueStopSeen + QueueInsertWait, o, found);
  check(found && (o.plain[62:59] == NodeBridgeTmo), "write not raised: no BRIDGE_TIMEOUT");
  expect_dropped("write behind one not raised", behind[1], mark, stopped);
  wait_cycles(200);
  @(negedge clk);
  inst_clock(1'b1);
  wait_cycles(300);
  check(inst_accesses == accesses, "instrument access after the clock restarted");
  check((writes_of('h31, 32'h5800_0031) == 0) && (writes_of('h32, 32'h5800_0032) == 0) &&
        (writes_of('h33, 32'h5800_0033) == 0) && (writes_of('h34, 32'h5800_0034) == 0),
        "a write that ended with the clock stopped was applied");
  access("write after the clock restarted", 2, PktWrite, 16'h0035, 32'h5800_0035, '0, NodeOk, '0,
         1'b1, h);
  finish_checks(1'b1);
endtask

// ===========================================================================
// Instrument reset around a request's last byte
// ===========================================================================

task automatic test_inst_reset_sweep();
  hdr_t  h;
  obs_t  o;
  obs_t  again;
  word_t record;
  word_t data;
  bit    found;
  int    mark;
  int    rest;
  int    index;
  sync_host(0, 7'd0, 7'd0, record);
  ack_min = 0;
  ack_max = 3;
  index   = 0;
  for (int offset = -45; offset <= 45; offset += 3) begin
    data = 32'h7600_0000 + index;
    h = req_hdr(0, PktWrite, 16'(16'h0760 + index), 1'b0, next_seq[0]);
    next_seq[0]++;
    index++;
    drain_queued(rest);
    mark = observed.size();
    send_logged(h, data, '0);
    if (rest + 15 + offset > 0) begin
      wait_cycles(rest + 15 + offset);
    end
    inst_reset(1'b0);
    wait_cycles(2);
    inst_clock(1'b0);

    wait_answer(h, mark, 1'b1, 1500, o, found);
    check(found, $sformatf("reset at offset %0d: request never answered FINAL", offset));
    if (found) begin
      $display("NOTE    reset at offset %0d: FINAL code %0d %s", offset, o.plain[62:59],
               o.inserted ? "inserted" : "in place");
      check(o.plain[62:59] inside {NodeOk, NodeInstReset}, $sformatf(
            "reset at offset %0d: code %0d, expected OK or INST_RESET", offset, o.plain[62:59]));

      // The retry gets the same answer from the record
      h.retry = 1'b1;
      h.tag   = h.tag + 4'd1;
      mark = observed.size();
      send_logged(h, data, '0);
      wait_answer(h, mark, 1'b1, 600, again, found);
      check(found, $sformatf("reset at offset %0d: retry never answered FINAL", offset));
      check(!found || (again.plain[57] && (again.plain[62:59] == o.plain[62:59])), $sformatf(
            "reset at offset %0d: retry answered code %0d replay %0d after code %0d", offset,
            again.plain[62:59], again.plain[57], o.plain[62:59]));
    end
    inst_clock(1'b1);
    wait_cycles(4);
    inst_reset(1'b1);
    wait_cycles(300);
  end
  access("write after the sweep", 0, PktWrite, 16'h077F, 32'h77FF_0001, '0, NodeOk, '0, 1'b1, h);
  finish_checks(1'b1);
endtask

// ===========================================================================
// Header errors that the HEC misses
// ===========================================================================

// The HEC generator x^8+x^2+x+1 shifted k bits up from the last HEC bit, as
// an error over header and HEC. It keeps the HEC good for every k.
function automatic logic [47:0] hec_escape(int k);
  return 48'h107 << k;
endfunction

task automatic test_hec_escape();
  hdr_t       h;
  hdr_t       bent;
  obs_t       o;
  word_t      record;
  word_t      value;
  word_t      data;
  pkt_bytes_t p;
  bit         found;
  int         mark;
  int         accesses;
  int         crc_before;
  bit         record_done;
  seq_t       record_seq;
  int         shifts[5] = '{0, 5, 8, 16, 24};
  sync_host(0, 7'd10, 7'd0, record);
  record_done = 1'b0;
  record_seq  = 7'd10;
  local_read(2, 16'h8006, value);
  crc_before = int'(value);

  foreach (shifts[i]) begin
    data = 32'hE140_0000 + i;
    h = req_hdr(0, PktWrite, 16'(16'h0010 + i), 1'b0, next_seq[0]);
    next_seq[0]++;
    p = build(h, {data, 32'h0});
    p[127:80] = p[127:80] ^ hec_escape(shifts[i]);
    bent = hdr_of(p);
    check(hec_good(p) && (bent.kind == KindRequest) && (bent.node == NodeId) && !bent.addr[15],
          $sformatf("shift %0d: corrupted header not a good request to this node", shifts[i]));
    check(bent != h, $sformatf("shift %0d: header unchanged", shifts[i]));

    // Converted with the HEC good, nothing applied, the response fails its CRC-16
    accesses = inst_accesses;
    mark = observed.size();
    send(p);
    wait_answer(bent, mark, 1'b0, AnswerWait, o, found);
    check(found, $sformatf("shift %0d: request not converted", shifts[i]));
    check(!found || (o.hec_ok && !o.crc_ok), $sformatf(
          "shift %0d: response to a corrupted header passes its CRC-16", shifts[i]));
    wait_cycles(200);
    check(inst_accesses == accesses, $sformatf(
          "shift %0d: corrupted header reached the instrument", shifts[i]));
    check(writes_of(int'(h.addr[InstRegW-1:0]), data) +
          writes_of(int'(bent.addr[InstRegW-1:0]), data) == 0, $sformatf(
          "shift %0d: write with a corrupted header applied", shifts[i]));
    expect_record($sformatf("shift %0d: after the corrupted header", shifts[i]), 0, 1'b1,
                  record_done, record_seq);

    // The retry is applied once, to the register it names
    h.retry = 1'b1;
    h.tag   = h.tag + 4'd1;
    expect_queued($sformatf("shift %0d: retry", shifts[i]), h, data, '0, NodeOk, '0, 1'b1);
    wait_cycles(50);
    check(writes_of(int'(h.addr[InstRegW-1:0]), data) == 1, $sformatf(
          "shift %0d: retry not applied once", shifts[i]));
    record_done = 1'b1;
    record_seq  = h.seq;
  end
  local_read(2, 16'h8006, value);
  check(int'(value) == crc_before + $size(shifts), $sformatf(
        "CRC_ERRORS %0d after %0d headers that escaped the HEC, %0d before", value, $size(shifts),
        crc_before));
  finish_checks(1'b1);
endtask

// ===========================================================================
// Ring-side reset, sync op and the retry of the first write
// ===========================================================================

task automatic test_reset_sync_retry();
  hdr_t       h;
  obs_t       o;
  word_t      record;
  word_t      value;
  word_t      data;
  pkt_bytes_t p;
  int         mark;
  int         accesses;
  seq_t       proposed;
  reg_addr_t  addr;
  for (int round = 0; round < 2; round++) begin
    addr = 16'(16'h0780 + round);

    // A done record from before the reset
    sync_host(0, 7'd20, 7'd0, record);
    access("write before the reset", 0, PktWrite, addr, 32'h7800_0000 + round, '0, NodeOk, '0,
           1'b1, h);
    ring_reset(8);
    wait_sync();
    expect_record("after the ring-side reset", 0, 1'b0, 1'b0, 7'd0);

    // The sync op makes a valid record that is not done
    proposed = 7'(50 + round);
    sync_host(0, proposed, 7'd3, record);
    check(record == {23'h0, 1'b1, 1'b0, proposed}, $sformatf(
          "round %0d: sync op after the reset returned %08h", round, record));
    expect_record("after the sync op", 0, 1'b1, 1'b0, proposed);
    local_read(2, 16'h8014, value);
    check(value == 32'h0000_0103, $sformatf("round %0d: BCAST_RECORD[0] %08h after the sync op",
                                            round, value));

    // First attempt corrupted, in its payload or in its header
    data = 32'h7810_0000 + round;
    h = req_hdr(0, PktWrite, addr, 1'b0, next_seq[0]);
    next_seq[0]++;
    check(h.seq == proposed + 7'd1, $sformatf("round %0d: first write has seq %0d", round, h.seq));
    p = flip_byte(build(h, {data, 32'h0}), (round == 0) ? 9 : 3, 8'h04);
    sent_writes.push_back('{h, data, 1'b0});
    accesses = inst_accesses;
    send(p);
    wait_cycles(300);
    check(inst_accesses == accesses, $sformatf("round %0d: corrupted attempt reached the instrument",
                                               round));
    expect_record("after the corrupted attempt", 0, 1'b1, 1'b0, proposed);

    // The retry is queued and applied once, never NO_RECORD
    h.retry = 1'b1;
    h.tag   = h.tag + 4'd1;
    expect_queued($sformatf("round %0d: retry of the first write", round), h, data, '0, NodeOk, '0,
                  1'b1);
    wait_cycles(50);
    check(writes_of(int'(addr), data) == 1, $sformatf("round %0d: retry not applied once", round));
    expect_record("after the retry", 0, 1'b1, 1'b1, h.seq);

    // A further retry is answered from the cache
    accesses = inst_accesses;
    h.tag = h.tag + 4'd1;
    mark = observed.size();
    send_logged(h, data, '0);
    expect_answer("second retry", h, mark, 1'b1, NodeOk, 1'b1, '0, 1'b1, o);
    wait_cycles(100);
    check(inst_accesses == accesses, $sformatf("round %0d: second retry reached the instrument",
                                               round));
  end
  finish_checks(1'b1);
endtask

// ===========================================================================
// Repeated register data and a byte slip
// ===========================================================================

localparam word_t FalseData = 32'h0000_00F5;

// Writes of one data word that, unscrambled, holds a good header at byte 6
task automatic send_false_data(int count);
  hdr_t   h;
  plain_t plain;
  int     host;
  plain = {FalseData, 32'h0};
  check(hec_calc(plain[63:24]) == plain[23:16], "write data holds no good header");
  for (int i = 0; i < count; i++) begin
    host = i % 3;
    h = req_hdr(host, PktWrite, 16'h8001, 1'b0, next_seq[host]);
    next_seq[host]++;
    send(build(h, plain));
  end
endtask

task automatic test_false_phase();
  hdr_t       h;
  pkt_bytes_t p;
  int         limit;
  int         rest;
  int         start;
  int         taken;
  int         old_phase;
  int         new_phase;
  int         wrong;
  bit         watching;
  limit = (6 + 1) * 16;
  fill_mode = 0;
  drain_queued(rest);
  send_false_data(30);
  wait_cycles(rest + 30 * 16 - 64);

  for (int trial = 0; trial < 10; trial++) begin
    int position;
    position = 1 + trial % 5;

    // Queue changes just after a rising edge, so the next byte goes out at cycle
    @(posedge clk);
    #1;
    drain_queued(rest);
    send_false_data(8);

    // One byte dropped from the header of a request, own or foreign
    h = req_hdr(2, PktWrite, 16'h8001, 1'b0, next_seq[2]);
    next_seq[2]++;
    if (trial >= 5) begin
      h.node = NodeId + 6'd3;
    end
    p = build(h, {FalseData, 32'h0});
    for (int i = 0; i < 16; i++) begin
      if (i != position) begin
        drive_q.push_back(byte_of(p, i));
      end
    end
    start = cycle + drive_q.size();
    send_false_data(16);
    old_phase = (start + 1) & 15;
    new_phase = start & 15;

    // The input model follows the rules, so a lock elsewhere is a false phase
    wrong    = 0;
    watching = 1'b1;
    fork
      while (watching) begin
        @(negedge clk);
        if ((cycle >= start) && (dl_state[0] == DelinSync) && (dl_lock[0] != old_phase) &&
            (dl_lock[0] != new_phase)) begin
          wrong++;
        end
      end
    join_none
    while (cycle < start + limit + 64) begin
      @(negedge clk);
    end
    watching = 1'b0;
    wait_cycles(2);

    taken = -1;
    for (int i = 0; i < observed.size(); i++) begin
      if ((taken < 0) && !observed[i].inserted && observed[i].hec_ok &&
          (observed[i].cycle - Latency >= start)) begin
        taken = observed[i].cycle - Latency - start;
      end
    end
    $display("NOTE    byte %0d dropped from a%s request: first conversion %0d bytes after the slip",
             position, (trial >= 5) ? " foreign" : "n own", taken);
    check((taken >= 0) && (taken <= limit), $sformatf(
          "byte %0d dropped: first conversion %0d bytes after the slip, limit %0d", position, taken,
          limit));
    check((taken < 0) || ((taken & 15) == 0), $sformatf(
          "byte %0d dropped: conversion at byte %0d of a packet", position, taken & 15));
    check(wrong == 0, $sformatf("byte %0d dropped: locked %0d bytes on a false phase", position,
                                wrong));
    check((dl_state[0] == DelinSync) && (dl_lock[0] == new_phase), $sformatf(
          "byte %0d dropped: lock at phase %0d, true phase %0d", position, dl_lock[0], new_phase));
  end
  finish_checks(1'b1);
endtask

// ===========================================================================
// Errors on both sides of the node
// ===========================================================================

// The node's output for a request, found by its converted header whatever
// its checks
task automatic wait_output(hdr_t header, int mark, output obs_t o, output bit found);
  int waited;
  found  = 1'b0;
  waited = 0;
  while (!found && (waited < AnswerWait)) begin
    for (int i = mark; i < observed.size(); i++) begin
      if (!found && !observed[i].inserted && (observed[i].header == as_response(header))) begin
        found = 1'b1;
        o     = observed[i];
      end
    end
    if (!found) begin
      @(negedge clk);
      waited++;
    end
  end
endtask

// Checks of the controller's receiver, from the testbench package
function automatic bit passes_checks(pkt_bytes_t p, output plain_t plain);
  hdr_t header;
  bit   hec_ok;
  bit   crc_ok;
  mpsn_tb_pkg::tb_parse(p, header, plain, hec_ok, crc_ok);
  return hec_ok && crc_ok;
endfunction

// A request corrupted before the node, then its response corrupted by the
// same error after it. Neither packet may pass the receiver's checks, and
// the instrument must not be touched.
task automatic error_twice(string what, hdr_t h, word_t word0, word_t word1, int index,
                           byte_t mask);
  pkt_bytes_t sent;
  pkt_bytes_t seen;
  plain_t     plain;
  obs_t       o;
  bit         found;
  int         mark;
  int         accesses;
  accesses = inst_accesses;
  sent     = flip_byte(build(h, {word0, word1}), index, mask);
  mark     = observed.size();
  send(sent);
  wait_output(hdr_of(sent), mark, o, found);
  check(found, {what, ": request not converted"});
  if (found) begin
    check(!passes_checks(o.raw, plain), $sformatf("%s: response %032h passes its checks", what,
                                                 o.raw));
    seen = flip_byte(o.raw, index, mask);
    check(!passes_checks(seen, plain), $sformatf(
          "%s: byte %0d XOR %02h after the node gives %032h, which passes its checks (payload %016h)",
          what, index, mask, seen, plain));
  end
  wait_cycles(200);
  check(inst_accesses == accesses, {what, ": instrument accessed"});
endtask

// Header byte 3 XOR 10 before and after the node, for a write, a
// compare-and-write and a read whose first payload byte reads as FINAL OK
task automatic test_hdr_twice();
  hdr_t    h;
  word_t   record;
  word_t   value;
  word_t   word0;
  word_t   word1;
  word_t   data;
  int      crc_before;
  pkt_op_e ops[3] = '{PktWrite, PktCas, PktRead};
  sync_host(0, 7'd20, 7'd0, record);
  access("write 0123", 0, PktWrite, 16'h0123, 32'h8000_1111, '0, NodeOk, '0, 1'b1, h);
  local_read(2, 16'h8006, value);
  crc_before = int'(value);

  foreach (ops[i]) begin
    case (ops[i])
      PktWrite: begin
        word0 = 32'h8000_5A5A;
        word1 = '0;
        data  = '0;
      end
      PktCas: begin
        word0 = inst_value('h123);
        word1 = 32'h8000_2222;
        data  = word0;
      end
      default: begin
        word0 = '0;
        word1 = '0;
        data  = inst_value('h123);
      end
    endcase
    value = inst_value('h123);
    h = req_hdr(0, ops[i], 16'h0123, 1'b0, next_seq[0]);
    next_seq[0]++;
    error_twice($sformatf("op %0d, header byte 3", ops[i]), h, word0, word1, 3, 8'h10);
    check(inst_value('h123) == value, $sformatf("op %0d: register 0123 changed", ops[i]));
    expect_record($sformatf("op %0d: after the corrupted header", ops[i]), 0, 1'b1, 1'b1,
                  h.seq - 7'd1);

    // The retry is queued and ends with the right answer
    h.retry = 1'b1;
    h.tag   = h.tag + 4'd1;
    expect_queued($sformatf("op %0d: retry", ops[i]), h, word0, word1, NodeOk, data, 1'b1);
    wait_cycles(50);
    case (ops[i])
      PktWrite: check(writes_of('h123, word0) == 1, "write retry not applied once");
      PktCas: check(inst_value('h123) == word1, "compare-and-write retry not applied");
      default: ;
    endcase
  end
  local_read(2, 16'h8006, value);
  check(int'(value) == crc_before, $sformatf("CRC_ERRORS %0d after bad headers, %0d before",
                                             value, crc_before));
  finish_checks(1'b1);
endtask

// Payload byte 9 XOR e before and after the node, for a node-local write
// answered in place and for a retry answered from the record
task automatic test_payload_twice();
  hdr_t  h;
  obs_t  o;
  word_t record;
  word_t value;
  word_t mask_before;
  int    crc_before;
  int    mark;
  byte_t errors[3] = '{8'h01, 8'h21, 8'hFF};
  sync_host(0, 7'd30, 7'd0, record);

  foreach (errors[i]) begin
    // Node-local write
    local_read(2, 16'h8001, mask_before);
    local_read(2, 16'h8006, value);
    crc_before = int'(value);
    h = req_hdr(0, PktWrite, 16'h8001, 1'b0, next_seq[0]);
    next_seq[0]++;
    error_twice($sformatf("GROUP_MASK write, payload byte 9 XOR %02h", errors[i]), h,
                32'h0000_0F00 + i, '0, 9, errors[i]);
    local_read(2, 16'h8001, value);
    check(value == mask_before, $sformatf("GROUP_MASK %08h after a corrupted write, was %08h",
                                          value, mask_before));
    local_read(2, 16'h8006, value);
    check(int'(value) == crc_before + 1, $sformatf("CRC_ERRORS %0d, expected %0d", value,
                                                   crc_before + 1));
    expect_record("after the corrupted node-local write", 0, 1'b1, i != 0, h.seq - 7'd1);

    h.retry = 1'b1;
    h.tag   = h.tag + 4'd1;
    mark    = observed.size();
    send_logged(h, 32'h0000_0F00 + i, '0);
    expect_answer("retry of the GROUP_MASK write", h, mark, 1'b1, NodeOk, 1'b0, '0, 1'b1, o);
    local_read(2, 16'h8001, value);
    check(value == 32'h0000_0F00 + i, $sformatf("GROUP_MASK %08h after the retry", value));

    // Retry answered from the record
    access("write 0140", 0, PktWrite, 16'h0140, 32'h0140_0000 + i, '0, NodeOk, '0, 1'b1, h);
    h.retry = 1'b1;
    h.tag   = h.tag + 4'd1;
    error_twice($sformatf("retry from the record, payload byte 9 XOR %02h", errors[i]), h,
                32'h0140_0000 + i, '0, 9, errors[i]);
    expect_record("after the corrupted retry", 0, 1'b1, 1'b1, h.seq);
    check(writes_of('h140, 32'h0140_0000 + i) == 1, "write 0140 not applied once");

    h.tag = h.tag + 4'd1;
    mark  = observed.size();
    send_logged(h, 32'h0140_0000 + i, '0);
    expect_answer("second retry of write 0140", h, mark, 1'b1, NodeOk, 1'b1, '0, 1'b1, o);
    wait_cycles(50);
    check(writes_of('h140, 32'h0140_0000 + i) == 1, "write 0140 applied again by a retry");
  end
  finish_checks(1'b1);
endtask

// The lock moves away at byte 2 of a request converted at byte 0. Two bad
// headers at the locked phase come first, and with DELTA at 1 a header
// that ends at the request's byte 0 takes the lock.
task automatic test_lock_move();
  hdr_t        h;
  obs_t        o;
  word_t       record;
  pkt_bytes_t  request;
  pkt_bytes_t  bad;
  pkt_bytes_t  seen;
  plain_t      plain;
  logic [39:0] decoy;
  bit          found;
  int          mark;
  int          accesses;
  int          rest;
  sync_host(0, 7'd40, 7'd0, record);
  access("DELIN delta 1", 2, PktWrite, 16'h8002, 32'h0000_0107, '0, NodeOk, '0, 1'b1, h);
  access("write 0150", 0, PktWrite, 16'h0150, 32'h0150_0000, '0, NodeOk, '0, 1'b1, h);
  wait_cycles(300);

  h = req_hdr(0, PktWrite, 16'h0150, 1'b0, next_seq[0]);
  next_seq[0]++;
  request = build(h, {32'h8000_0150, 32'h0});
  decoy   = 40'hA5_0000_0000;
  for (int x = 0; x < 256; x++) begin
    if (hec_calc({decoy[39:8], 8'(x)}) == byte_of(request, 0)) begin
      decoy[7:0] = 8'(x);
    end
  end
  check(hec_calc(decoy) == byte_of(request, 0), "no decoy header found");
  bad = flip_byte(IdlePkt, 5, 8'h01);

  drain_queued(rest);
  send(bad);
  bad[39:0] = decoy;
  send(bad);
  accesses = inst_accesses;
  mark     = observed.size();
  send(request);
  for (int i = 0; i < 6; i++) begin
    send(IdlePkt);
  end
  wait_output(h, mark, o, found);
  check(found, "lock move: request not converted");
  if (found) begin
    check(!passes_checks(o.raw, plain), $sformatf("lock move: response %032h passes its checks",
                                                 o.raw));
    seen = flip_byte(o.raw, 5, 8'h5F);
    check(!passes_checks(seen, plain), $sformatf(
          "lock move: HEC XOR 5F after the node gives %032h, which passes its checks", seen));
    check((o.raw[127:80] == convert_header(request) >> 80) && (o.raw[79:16] == request[79:16]),
          $sformatf("lock move: output %032h is not the request converted in full", o.raw));
  end
  wait_cycles(300);
  check(dl_state[0] == DelinSync, "lock move: input model not back in SYNC");
  check(inst_accesses == accesses, "lock move: instrument accessed");
  expect_record("lock move: record", 0, 1'b1, 1'b1, h.seq - 7'd1);

  h.retry = 1'b1;
  h.tag   = h.tag + 4'd1;
  expect_queued("lock move: retry", h, 32'h8000_0150, '0, NodeOk, '0, 1'b1);
  wait_cycles(50);
  check(writes_of('h150, 32'h8000_0150) == 1, "lock move: retry not applied once");
  access("DELIN default", 2, PktWrite, 16'h8002, 32'h0000_0607, '0, NodeOk, '0, 1'b1, h);
  finish_checks(1'b1);
endtask

// ===========================================================================
// Lock moves to a later phase
// ===========================================================================

// Lets the bytes queued reach the node, then the packets after them
task automatic wait_drained(int packets);
  while (drive_q.size() > 0) begin
    @(negedge clk);
  end
  wait_cycles(16 * packets);
endtask

// The lock moves at the old phase's second bad header to a phase one to
// five bytes later, whose header check then meets a packet of the old phase
task automatic test_move_later();
  hdr_t       h;
  pkt_bytes_t request;
  pkt_bytes_t previous;
  byte_t      junk     [2];
  int         rest;

  // One byte of an idle sent twice, at each position, at DELTA 1
  set_local(16'h8002, 32'h0000_0107);
  for (int position = 0; position < 16; position++) begin
    drain_queued(rest);
    repeat (4) send(IdlePkt);
    for (int i = 0; i < 16; i++) begin
      drive_q.push_back(byte_of(IdlePkt, i));
      if (i == position) begin
        drive_q.push_back(byte_of(IdlePkt, i));
      end
    end
    repeat (6) send(IdlePkt);
    wait_drained(2);
    check(dl_state[0] == DelinSync, $sformatf("byte %0d sent twice: input model not in SYNC",
                                              position));
  end

  // Two bytes of garbage, then requests to another node of which one forms
  // a good header at the old phase, tried in each of nine places
  set_local(16'h8002, 32'h0000_0607);
  for (int place = 0; place < 9; place++) begin
    drain_queued(rest);
    repeat (8) send(IdlePkt);
    junk[0] = 8'($urandom());
    junk[1] = 8'($urandom());
    drive_q.push_back(junk[0]);
    drive_q.push_back(junk[1]);
    previous[15:0] = {junk[0], junk[1]};
    for (int k = 0; k < 9; k++) begin
      h = make_hdr(KindRequest, NodeId + 6'd1, 4'($urandom()), 2'd0, PktWrite, 1'b0,
                   7'($urandom()), 16'($urandom()));
      if (k == place) begin
        h.addr[15:8] = hec_calc({previous[15:0], h[39:16]});
      end
      request = build(h, {$urandom(), 32'h0});
      send(request);
      previous = request;
    end
    repeat (12) send(IdlePkt);
    wait_drained(2);
    check(dl_state[0] == DelinSync, $sformatf("false header in request %0d: input model not in SYNC",
                                              place));
  end
  finish_checks(1'b1);
endtask

// A FINAL that waits while the old lock fails is inserted at a boundary of
// the new phase, after the lock has moved there
task automatic test_move_insert();
  hdr_t       h;
  obs_t       o;
  word_t      record;
  pkt_bytes_t request;
  int         rest;
  int         mark;
  sync_host(0, 7'd0, 7'd0, record);
  set_local(16'h8002, 32'h0000_060F);
  for (int wait_edges = 4; wait_edges <= 24; wait_edges++) begin
    ack_min = wait_edges;
    ack_max = wait_edges;
    drain_queued(rest);
    repeat (4) send(IdlePkt);
    h = req_hdr(0, PktWrite, 16'(16'h0400 + wait_edges), 1'b0, next_seq[0]);
    next_seq[0]++;
    mark = observed.size();
    send_logged(h, 32'h0400_0000 + wait_edges, '0);
    garbage(10);
    repeat (10) send(IdlePkt);
    expect_answer($sformatf("write with %0d wait edges", wait_edges), h, mark, 1'b1, NodeOk,
                  1'b0, '0, 1'b0, o);
    check(o.inserted, $sformatf("write with %0d wait edges: FINAL not inserted", wait_edges));
    wait_drained(4);
    check(dl_state[1] == DelinSync, $sformatf(
          "write with %0d wait edges: output stream not in SYNC", wait_edges));
  end
  ack_min = 0;
  ack_max = 3;

  // Nor does a conversion start on the byte after the move, here a payload
  // byte of the new phase that reads as byte 0 of a request to this node
  for (int trial = 0; trial < 4; trial++) begin
    drain_queued(rest);
    repeat (4) send(IdlePkt);
    garbage(10);
    repeat (5) send(IdlePkt);
    h       = make_hdr(KindRequest, NodeId + 6'd2, 4'($urandom()), 2'd1, PktRead, 1'b0,
                       7'($urandom()), 16'($urandom()));
    request = build(h, '0);
    request = build(h, {{2'(KindRequest), NodeId} ^ byte_of(request, 6), 56'h0});
    check(byte_of(request, 6) == {2'(KindRequest), NodeId}, "payload byte 6 not built");
    send(request);
    repeat (8) send(IdlePkt);
    wait_drained(2);
    check(dl_state[1] == DelinSync, $sformatf("trial %0d: output stream not in SYNC", trial));
  end
  set_local(16'h8002, 32'h0000_0607);
  finish_checks(1'b1);
endtask

// ===========================================================================
// Insertion timing
// ===========================================================================

// Core cycles from the acknowledge, the instrument edge that samples
// inst_ack_i high, to the core edge that takes byte 0 of the first boundary
// an inserted FINAL may use
localparam int InsertAfter = 10;

// Input cycles from the completion cycle, in which the ring side hands a
// final answer to insertion, to the first boundary an inserted FINAL may use
localparam int InsertFromCompletion = 4;

// Checks one insertion against the rule counted from its completion cycle
task automatic check_from_result(string what, int used_cycle, int completion, inout int least,
                                 inout int most);
  check(used_cycle - completion >= InsertFromCompletion, $sformatf(
        "%s: FINAL at a boundary %0d cycles after its completion cycle", what,
        used_cycle - completion));
  least = (used_cycle - completion < least) ? used_cycle - completion : least;
  foreach (boundary_time[c]) begin
    if ((c < used_cycle) && (c >= completion) && boundary_ok[c]) begin
      check(c - completion < InsertFromCompletion, $sformatf(
            "%s: boundary %0d cycles after the completion cycle passed over", what,
            c - completion));
      most = (c - completion > most) ? c - completion : most;
    end
  end
endtask

// One write at a time, each with its own access time and instrument clock
// period, so the acknowledge falls at every offset from the boundaries. The
// FINAL takes the first boundary with a good last header whose byte 0
// arrives InsertAfter or more core cycles after the acknowledge.
task automatic test_insert_timing();
  hdr_t  h;
  obs_t  o;
  word_t record;
  int    rest;
  int    mark;
  real   used_least;
  real   passed_most;
  int    ring_least;
  int    ring_most;
  int    local_least;
  int    local_most;
  sync_host(0, 7'd0, 7'd0, record);
  ring_least  = NoLimit;
  ring_most   = -1;
  local_least = NoLimit;
  local_most  = -1;
  used_least  = 1.0e6;
  passed_most = -1.0;
  for (int n = 0; n < 200; n++) begin
    int  used_cycle;
    real used;
    inst_half = $urandom_range(InstPeriod, InstPeriod / 4);
    ack_min   = $urandom_range(12, 0);
    ack_max   = ack_min;
    drain_queued(rest);
    repeat ($urandom_range(3, 1)) send(IdlePkt);
    wait_drained(0);
    boundary_time.delete();
    boundary_ok.delete();
    timing_on = 1'b1;
    h = req_hdr(0, PktWrite, 16'(16'h0500 + n), 1'b0, next_seq[0]);
    next_seq[0]++;
    mark = observed.size();
    send_logged(h, 32'h0500_0000 + n, '0);
    expect_answer($sformatf("write %0d", n), h, mark, 1'b1, NodeOk, 1'b0, '0, 1'b0, o);
    timing_on = 1'b0;
    check(o.inserted, $sformatf("write %0d: FINAL not inserted", n));
    used_cycle = o.cycle - Latency;
    check(boundary_time.exists(used_cycle), $sformatf("write %0d: FINAL not at a boundary", n));
    if (!o.inserted || !boundary_time.exists(used_cycle)) begin
      continue;
    end
    check_from_result($sformatf("write %0d", n), used_cycle, result_cycle + 1, ring_least,
                      ring_most);
    used = (real'(boundary_time[used_cycle]) - real'(ack_time)) / CorePeriod;
    used_least = (used < used_least) ? used : used_least;
    check(used >= InsertAfter, $sformatf(
          "write %0d: FINAL inserted at a boundary %.2f core cycles after the acknowledge", n, used));
    foreach (boundary_time[c]) begin
      real passed;
      passed = (real'(boundary_time[c]) - real'(ack_time)) / CorePeriod;
      if ((c < used_cycle) && boundary_ok[c] && (passed > 0.0)) begin
        passed_most = (passed > passed_most) ? passed : passed_most;
        check(passed < InsertAfter, $sformatf(
              "write %0d: boundary %.2f core cycles after the acknowledge passed over", n, passed));
      end
    end
  end
  $display("NOTE    boundaries used from %.2f core cycles after the acknowledge, passed over up to %.2f",
           used_least, passed_most);
  check(used_least < InsertAfter + 1, $sformatf(
        "no FINAL used a boundary within a cycle of %0d core cycles", InsertAfter));
  check(passed_most > InsertAfter - 1, $sformatf(
        "no boundary within a cycle below %0d core cycles passed over", InsertAfter));
  $display("NOTE    from the completion cycle: boundaries used from %0d cycles, passed over up to %0d",
           ring_least, ring_most);
  check(ring_least == InsertFromCompletion, $sformatf(
        "no FINAL used a boundary %0d cycles after its completion cycle", InsertFromCompletion));
  check(ring_most == InsertFromCompletion - 1, $sformatf(
        "no boundary %0d cycles after the completion cycle passed over", InsertFromCompletion - 1));

  // Node-local compare-and-writes, completed at their commit on the ring side
  for (int n = 0; n < 40; n++) begin
    int used_cycle;
    drain_queued(rest);
    repeat ($urandom_range(3, 1)) send(IdlePkt);
    wait_drained(0);
    boundary_time.delete();
    boundary_ok.delete();
    timing_on = 1'b1;
    h = req_hdr(0, PktCas, 16'h8001, 1'b0, next_seq[0]);
    next_seq[0]++;
    mark = observed.size();
    send_logged(h, 32'(n), 32'(n + 1));
    expect_answer($sformatf("cas %0d", n), h, mark, 1'b1, NodeOk, 1'b0, 32'(n), 1'b1, o);
    timing_on = 1'b0;
    check(o.inserted, $sformatf("cas %0d: FINAL not inserted", n));
    used_cycle = o.cycle - Latency;
    check(boundary_time.exists(used_cycle), $sformatf("cas %0d: FINAL not at a boundary", n));
    if (o.inserted && boundary_time.exists(used_cycle)) begin
      check_from_result($sformatf("cas %0d", n), used_cycle, commit_cycle, local_least,
                        local_most);
    end
  end
  $display("NOTE    node-local FINALs: boundaries used from %0d cycles after the commit",
           local_least);
  inst_half = InstPeriod / 2;
  ack_min   = 0;
  ack_max   = 3;
  finish_checks(1'b1);
endtask

// Every conversion with good checks, and every insertion, carries the
// CRC-16 of the bytes seen
task automatic test_fresh_check();
  hdr_t        h;
  word_t       record;
  logic [39:0] header;
  int          mark;
  int          converted;
  int          inserted;
  logic [15:0] expected;
  sync_host(0, 7'd50, 7'd0, record);
  sync_host(1, 7'd60, 7'd0, record);
  mark = observed.size();
  access("write 0160", 0, PktWrite, 16'h0160, 32'h0160_0001, '0, NodeOk, '0, 1'b1, h);
  access("read 0160", 1, PktRead, 16'h0160, '0, '0, NodeOk, 32'h0160_0001, 1'b1, h);
  access("cas 0160", 0, PktCas, 16'h0160, 32'h0160_0001, 32'h0160_0002, NodeOk, 32'h0160_0001,
         1'b1, h);
  access("NODE_INFO", 1, PktRead, 16'h8000, '0, '0, NodeOk, {16'h0, 8'd1, 2'b00, NodeId}, 1'b1, h);
  access("GROUP_MASK cas", 0, PktCas, 16'h8001, 32'h0, 32'h3, NodeOk, 32'h0, 1'b1, h);
  access("missing", 1, PktWrite, 16'h8020, 32'h1, '0, NodeBadReg, '0, 1'b1, h);
  converted = 0;
  inserted  = 0;
  for (int i = mark; i < observed.size(); i++) begin
    header   = observed[i].raw[127:88];
    expected = mpsn_tb_pkg::tb_crc16_pay(mpsn_tb_pkg::tb_crc16_seed(header),
                                         observed[i].raw[79:16]);
    check(observed[i].raw[15:0] == expected, $sformatf(
          "packet %032h: check bytes %04h, CRC-16 of the bytes seen %04h", observed[i].raw,
          observed[i].raw[15:0], expected));
    check(mpsn_tb_pkg::tb_hec_ok(observed[i].raw), $sformatf("packet %032h: HEC bad",
                                                            observed[i].raw));
    if (observed[i].inserted) begin
      inserted++;
    end else begin
      converted++;
    end
  end
  check(converted == 6, $sformatf("%0d conversions seen, expected 6", converted));
  check(inserted == 4, $sformatf("%0d insertions seen, expected 4", inserted));
  finish_checks(1'b1);
endtask

// ===========================================================================
// Counter saturation
// ===========================================================================

localparam int    CounterTop   = 16'hFFFF;
localparam int    CountBelow   = 5;
localparam int    PreloadDrops = 16'hFFFC;

// Checks a counter read against a count kept by the test, which the counter
// follows up to its maximum
task automatic expect_counter(string what, reg_addr_t addr, int count);
  word_t value;
  int    want;
  want = (count > CounterTop) ? CounterTop : count;
  local_read(2, addr, value);
  $display("NOTE    %s: read %0d, expected %0d after %0d events", what, value, want, count);
  check(value == 32'(want), $sformatf("%s: read %0d, expected %0d from %0d events", what, value,
                                      want, count));
endtask

// Idle packet with a bad HEC whose corrupted byte forms no good header at
// another phase, so the lock cannot move
task automatic bad_hec_idle(output pkt_bytes_t p);
  bit clean;
  clean = 1'b0;
  for (int flip = 1; (flip < 256) && !clean; flip++) begin
    p     = flip_byte(IdlePkt, 5, byte_t'(flip));
    clean = 1'b1;
    for (int e = 6; e <= 10; e++) begin
      logic [39:0] header;
      header = {byte_of(p, e - 5), byte_of(p, e - 4), byte_of(p, e - 3), byte_of(p, e - 2),
                byte_of(p, e - 1)};
      if (hec_calc(header) == byte_of(p, e)) begin
        clean = 1'b0;
      end
    end
  end
  check(clean, "no HEC corruption leaves every other phase bad");
endtask

task automatic wait_sent();
  while (drive_q.size() != 0) begin
    @(negedge clk);
  end
  wait_cycles(64);
endtask

// Runs of 14 bad headers at the locked phase, each ended by a good one, so
// the node stays in SYNC at ALPHA 15
task automatic send_bad_headers(int count);
  pkt_bytes_t bad;
  bad_hec_idle(bad);
  while (count > 0) begin
    while (drive_q.size() > 256) begin
      @(negedge clk);
    end
    for (int k = 0; (k < 14) && (count > 0); k++) begin
      send(bad);
      count--;
    end
    send(IdlePkt);
  end
  wait_sent();
endtask

// Reads of this node with a good HEC and a bad CRC-16, which change nothing
task automatic send_bad_crcs(int count);
  pkt_bytes_t p;
  hdr_t       h;
  for (int i = 0; i < count; i++) begin
    while (drive_q.size() > 256) begin
      @(negedge clk);
    end
    h = req_hdr(i % 3, PktRead, 16'h0020, 1'b0, next_seq[i % 3]);
    p = build(h, '0);
    send(flip_byte(p, 15, 8'h01));
  end
  wait_sent();
endtask

// One response inserted and two dropped: three writes go out with their
// PENDING answers, then requests to other nodes only keep the insertion
// buffer occupied after the first FINAL
task automatic drop_round(int round);
  hdr_t h;
  int   dropped;
  fill_mode       = 0;
  fill_idle_every = 0;
  wait_cycles(200);
  ack_min = 30;
  ack_max = 30;
  for (int host = 0; host < 3; host++) begin
    h = req_hdr(host, PktWrite, 16'(16'h0360 + 4 * round + host), 1'b0, next_seq[host]);
    next_seq[host]++;
    send_logged(h, 32'h0360_0000 + 16 * round + host, '0);
  end
  fill_mode = 1;
  wait_cycles(int'(m_insert_limit) + 800);
  dropped = 0;
  foreach (exp_insert_valid[i]) begin
    if (exp_insert_valid[i] && (cycle - exp_insert_time[i] > int'(m_insert_limit) + 64)) begin
      exp_insert_valid[i] = 1'b0;
      m_insert_drops++;
      dropped++;
    end
  end
  check(dropped == 2, $sformatf("round %0d: %0d responses due for a drop, expected 2", round,
                                dropped));
  fill_mode = 0;
  ack_min   = 0;
  ack_max   = 3;
  wait_cycles(300);
endtask

// HEC_ERRORS and CRC_ERRORS reach their maximum by real errors. INSERT_DROPS
// would need 65,535 instrument accesses, so it is preloaded by a force to
// PreloadDrops and the last drops are real.
task automatic test_counters();
  word_t record;
  for (int host = 0; host < 3; host++) begin
    sync_host(host, 7'd0, 7'd0, record);
  end
  set_local(16'h8002, 32'h0000_060F);

  send_bad_headers(CounterTop - CountBelow);
  expect_counter("HEC_ERRORS below its maximum", 16'h8005, m_hec_errors);
  send_bad_headers(CountBelow);
  expect_counter("HEC_ERRORS at its maximum", 16'h8005, m_hec_errors);
  send_bad_headers(40);
  check(m_hec_errors > CounterTop, $sformatf("%0d bad headers counted by the model",
                                             m_hec_errors));
  expect_counter("HEC_ERRORS held", 16'h8005, m_hec_errors);

  send_bad_crcs(CounterTop - CountBelow);
  expect_counter("CRC_ERRORS below its maximum", 16'h8006, m_crc_errors);
  send_bad_crcs(CountBelow);
  expect_counter("CRC_ERRORS at its maximum", 16'h8006, m_crc_errors);
  send_bad_crcs(40);
  check(m_crc_errors > CounterTop, $sformatf("%0d bad CRC-16 requests counted by the model",
                                             m_crc_errors));
  expect_counter("CRC_ERRORS held", 16'h8006, m_crc_errors);

  set_local(16'h8004, 32'd40);
  expect_counter("INSERT_DROPS before the preload", 16'h8007, m_insert_drops);
  force dut.u_regs.insert_drops_q = 16'(PreloadDrops);
  wait_cycles(2);
  release dut.u_regs.insert_drops_q;
  m_insert_drops = PreloadDrops;
  expect_counter("INSERT_DROPS preloaded", 16'h8007, m_insert_drops);
  for (int round = 0; round < 3; round++) begin
    drop_round(round);
    expect_counter($sformatf("INSERT_DROPS after drop round %0d", round), 16'h8007,
                   m_insert_drops);
  end
  set_local(16'h8004, 32'h400);

  // Reads and an instrument reset leave the counters, a ring-side reset
  // clears them
  expect_counter("HEC_ERRORS read again", 16'h8005, m_hec_errors);
  expect_counter("CRC_ERRORS read again", 16'h8006, m_crc_errors);
  expect_counter("INSERT_DROPS read again", 16'h8007, m_insert_drops);
  inst_reset(1'b0);
  wait_cycles(200);
  inst_reset(1'b1);
  wait_cycles(400);
  expect_counter("HEC_ERRORS after an instrument reset", 16'h8005, m_hec_errors);
  expect_counter("CRC_ERRORS after an instrument reset", 16'h8006, m_crc_errors);
  expect_counter("INSERT_DROPS after an instrument reset", 16'h8007, m_insert_drops);
  ring_reset(20);
  wait_sync();
  expect_counter("HEC_ERRORS after a ring-side reset", 16'h8005, 0);
  expect_counter("CRC_ERRORS after a ring-side reset", 16'h8006, 0);
  expect_counter("INSERT_DROPS after a ring-side reset", 16'h8007, 0);
  finish_checks(1'b1);
endtask

// A write to register 0022 cut by a transmitter reset after byte k, with
// zero bytes up to byte 15, for k from 0 to 14 (k = 7 leaves bytes 8 to 15
// zero). The cut packets are built by the package functions, as the
// transmitter builds them, and none may reach the instrument with data it was
// not given. A whole write comes last, so no answer of the node that depends
// on the key precedes the cuts.
task automatic test_reset_cut();
  hdr_t        h;
  obs_t        o;
  plain_t      plain;
  plain_t      seen;
  plain_t      wire_payload;
  logic [15:0] seed;
  pkt_bytes_t  full;
  pkt_bytes_t  keep;
  pkt_bytes_t  cut;
  bit          found;
  int          mark;
  int          accesses;
  int          logged;
  plain = {32'h0000_1234, 32'h0};

  for (int last = 0; last < PktBytes - 1; last++) begin
    h = req_hdr(0, PktWrite, 16'h0022, 1'b0, next_seq[0]);
    next_seq[0]++;
    seed         = crc16_hdr(h);
    wire_payload = plain ^ scramble_key(seed);
    full         = {h, hec_of(h), wire_payload, crc16_payload(seed, wire_payload)};
    keep         = '1;
    keep         = keep << (8 * (PktBytes - 1 - last));
    cut          = full & keep;
    accesses     = inst_accesses;
    logged       = write_log.size();
    mark         = observed.size();
    keyless_pkts.push_back(cut);
    send(cut);
    wait_output(hdr_of(cut), mark, o, found);
    check(found, $sformatf("write cut after byte %0d not converted", last));
    wait_cycles(200);

    for (int i = logged; i < write_log.size(); i++) begin
      check((write_log[i].addr == 'h22) && (write_log[i].data == plain[63:32]), $sformatf(
            "write cut after byte %0d applied to %04h with %08h", last, write_log[i].addr,
            write_log[i].data));
    end
    check(inst_accesses - accesses == write_log.size() - logged, $sformatf(
          "write cut after byte %0d read the instrument", last));
    if (found && (cut != full)) begin
      check(!passes_checks(o.raw, seen), $sformatf(
            "write cut after byte %0d answered %032h, which passes its checks", last, o.raw));
    end
    $display("NOTE    write cut after byte %0d: %032h answered %032h", last, cut, o.raw);
  end

  access("whole write 0022", 0, PktWrite, 16'h0022, 32'h0000_5678, '0, NodeOk, '0, 1'b1, h);
  wait_cycles(100);
  check(writes_of('h22, 32'h0000_5678) == 1, "whole write 0022 not applied once");
  finish_checks(1'b1);
endtask
