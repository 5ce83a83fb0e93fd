// Expected frames per sink, matched by payload id

class lrs_expectation;
  longint id;
  bytes_t data;
  string  key;
  int     order;
  bit     optional;
  int     seen;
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

  protected lrs_expectation expected[string][longint];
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
    expected[sink][item.id] = item;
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
      error($sformatf("%s received unexpected frame %0d, %0d bytes, DA %s", sink, id, data.size(),
                      mac_str(mac_at(data, 0))));
      return;
    end
    item = expected[sink][id];
    item.seen++;
    if (item.seen > 1) begin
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
    if (last_order.exists(sink) && last_order[sink].exists(item.key) &&
        last_order[sink][item.key] > item.order)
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
        lost++;
        error($sformatf("%s never received frame %0d", sink, id));
      end
    end
    $display("%s: %0d frames matched, %0d lost, %0d ring-control frames ignored, %0d errors", name,
             matched, lost, ring_frames, errors);
    return errors;
  endfunction

endclass
