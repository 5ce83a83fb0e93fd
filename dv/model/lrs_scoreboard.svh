// Expected frames per sink, matched by payload id

class lrs_expectation;
  longint id;
  bytes_t data;
  string  key;
  int     order;
  bit     optional;
  int     seen;
  realtime expected_at;
endclass

class lrs_scoreboard;
  string name;
  int    errors;
  int    matched;
  int    ring_frames;
  int    max_reports = 20;

  // Sinks listed here may see ring-control frames from the ring engine. They are counted and
  // otherwise ignored.
  bit        ring_ctrl_allowed[string];
  mac_addr_t ring_group = DefaultGroup;

  // Topology changes. From change_lag before a change starts until it ends, a data frame may be
  // lost or flooded to a sink the model did not name, because the FDBs are flushed and the ring
  // ports move. It must still arrive unchanged and at most once at each sink. Tests that do not
  // call change_begin() keep the strict checks.
  realtime change_start[$];
  realtime change_stop[$];
  realtime change_lag = 2_000_000.0;
  int      lost_in_change;
  int      strays_in_change;
  longint  repeated_ids[$];

  protected lrs_expectation expected[string][longint];
  protected bytes_t known_data[longint];
  protected realtime known_time[longint];
  protected int stray_seen[string][longint];
  protected int last_order[string][string];
  protected int next_order;

  function new(string name = "sb");
    this.name = name;
  endfunction

  // Test id from the payload. Frames without one (ring-control frames, minimum CPU frames) are
  // known by an FNV-1a hash of their bytes instead. A CRC would not do, because over a frame and
  // its FCS it always gives the same residue.
  function longint identify(const ref bytes_t data);
    longint id = frame_id(data);
    logic [31:0] hash = 32'h811C_9DC5;
    if (id >= 0) return id;
    foreach (data[i]) hash = (hash ^ data[i]) * 32'h0100_0193;
    return 64'h1_0000_0000 + hash;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= max_reports) $error("%s: %s", name, text);
    else if (errors == max_reports + 1) $error("%s: further errors not shown", name);
  endfunction

  // Expected bytes at a sink, in the form the sink logs them. Frames that share a key must
  // arrive in the order they were expected. An optional frame may be missing.
  function void expect_frame(string sink, bytes_t data, string key = "", bit optional = 0);
    lrs_expectation item = new();
    item.id = identify(data);
    if (expected.exists(sink) && expected[sink].exists(item.id)) begin
      error($sformatf("frame %0d expected twice at %s", item.id, sink));
      return;
    end
    item.data = data;
    item.key = key;
    item.order = next_order++;
    item.optional = optional;
    item.expected_at = $realtime;
    expected[sink][item.id] = item;
    if (!known_data.exists(item.id)) begin
      known_data[item.id] = data;
      known_time[item.id] = item.expected_at;
    end
  endfunction

  function void change_begin(realtime at = $realtime);
    change_start.push_back(at);
    change_stop.push_back(-1.0);
  endfunction

  function void change_end(realtime at = $realtime);
    if (change_stop.size() > 0 && change_stop[$] < 0.0) change_stop[$] = at;
  endfunction

  // time falls in a change, or in the lag before one
  function bit in_change(realtime at);
    foreach (change_start[i])
      if (at >= change_start[i] - change_lag && (change_stop[i] < 0.0 || at <= change_stop[i]))
        return 1;
    return 0;
  endfunction

  // A copy that the model did not predict, of a frame sent during a change
  protected function bit take_stray(string sink, longint id, const ref bytes_t data);
    bytes_t reference;
    if (!known_data.exists(id)) return 0;
    if (!in_change(known_time[id]) && !in_change($realtime)) return 0;
    reference = known_data[id];
    if (!stray_seen.exists(sink) || !stray_seen[sink].exists(id)) stray_seen[sink][id] = 0;
    stray_seen[sink][id]++;
    if (stray_seen[sink][id] > 1) begin
      repeated_ids.push_back(id);
      error($sformatf("%s received frame %0d %0d times during a topology change", sink, id,
                      stray_seen[sink][id]));
    end
    else if (data != reference && data != wire_image(reference) && wire_image(data) != reference)
      error($sformatf("%s frame %0d corrupted (flooded during a topology change)", sink, id));
    else strays_in_change++;
    return 1;
  endfunction

  // A frame logged by a sink
  function void observe(string sink, bytes_t data);
    longint id = identify(data);
    lrs_expectation item;
    if (!expected.exists(sink) || !expected[sink].exists(id)) begin
      if (data.size() >= 14 && mac_at(data, 0) == ring_group && ring_ctrl_allowed.exists(sink)) begin
        ring_frames++;
        return;
      end
      if (take_stray(sink, id, data)) return;
      error($sformatf("%s received unexpected frame %0d, %0d bytes, DA %s", sink, id, data.size(),
                      mac_str(mac_at(data, 0))));
      return;
    end
    item = expected[sink][id];
    item.seen++;
    if (item.seen > 1) begin
      repeated_ids.push_back(id);
      error($sformatf("%s received frame %0d %0d times", sink, id, item.seen));
      return;
    end
    if (data != item.data) begin
      int first = 0;
      while (first < data.size() && first < item.data.size() && data[first] == item.data[first])
        first++;
      error($sformatf("%s frame %0d corrupted: %0d bytes, expected %0d, first difference at %0d",
                      sink, id, data.size(), item.data.size(), first));
      return;
    end
    // A path that changes in a topology change can overtake frames still on the old path, and
    // order is promised only within one switch
    if (last_order.exists(sink) && last_order[sink].exists(item.key) &&
        last_order[sink][item.key] > item.order && !in_change(item.expected_at))
      error($sformatf("%s frame %0d out of order within '%s'", sink, id, item.key));
    last_order[sink][item.key] = item.order;
    matched++;
  endfunction

  // the bytes expected for a frame at a sink, if it is expected there
  function bit expected_data(string sink, const ref bytes_t data, output bytes_t expected_bytes);
    longint id = identify(data);
    if (!expected.exists(sink) || !expected[sink].exists(id)) return 0;
    expected_bytes = expected[sink][id].data;
    return 1;
  endfunction

  function int outstanding(bit include_optional = 0);
    int count = 0;
    foreach (expected[sink, id])
      if (expected[sink][id].seen == 0 && (include_optional || !expected[sink][id].optional)) count++;
    return count;
  endfunction

  // required frames still missing that no topology change excuses
  function int outstanding_strict();
    int count = 0;
    foreach (expected[sink, id])
      if (expected[sink][id].seen == 0 && !expected[sink][id].optional &&
          !in_change(expected[sink][id].expected_at))
        count++;
    return count;
  endfunction

  // frames of this sink that arrived, for tests that account for drops themselves
  function int seen_count(string sink);
    int count = 0;
    lrs_expectation row[longint];
    if (!expected.exists(sink)) return 0;
    row = expected[sink];
    foreach (row[id]) if (row[id].seen != 0) count++;
    return count;
  endfunction

  function int missing_optional(string sink);
    int count = 0;
    lrs_expectation row[longint];
    if (!expected.exists(sink)) return 0;
    row = expected[sink];
    foreach (row[id]) if (row[id].seen == 0 && row[id].optional) count++;
    return count;
  endfunction

  function void forget(string sink);
    expected.delete(sink);
  endfunction

  // end of test: every required frame must have arrived
  function int finish();
    int lost = 0;
    foreach (expected[sink, id]) begin
      if (expected[sink][id].seen == 0 && !expected[sink][id].optional) begin
        if (in_change(expected[sink][id].expected_at)) lost_in_change++;
        else begin
          lost++;
          error($sformatf("%s never received frame %0d", sink, id));
        end
      end
    end
    $display("%s: %0d frames matched, %0d lost, %0d ring-control frames ignored, %0d errors", name,
             matched, lost, ring_frames, errors);
    if (change_start.size() > 0)
      $display("%s: %0d topology changes, %0d frames lost and %0d flooded copies in them", name,
               change_start.size(), lost_in_change, strays_in_change);
    return errors;
  endfunction

endclass
