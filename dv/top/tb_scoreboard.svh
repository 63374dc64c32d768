// SCOREBOARD

class tb_scoreboard;
  tb_switch_model model;
  tb_decision decisions[int unsigned];
  tb_frame expected[N_PORTS][int unsigned];
  int unsigned last_id[string];  // per ingress port, egress port and class
  int errors;
  int matched[N_PORTS];
  int seen_ingress;
  bit tolerant[int unsigned];  // frames that may be lost or reach other ports, never twice
  bit tolerant_seen[N_PORTS][int unsigned];
  int tolerant_arrivals;

  function new(tb_switch_model model);
    this.model = model;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 20) $error("scoreboard: %s", text);
  endfunction

  function void expect_copies(tb_decision d);
    seen_ingress++;
    decisions[d.frame.id] = d;
    foreach (d.copies[p]) expected[p][d.frame.id] = d.copies[p];
  endfunction

  // Checks one frame received from the switch on a line port or the host port
  function tb_decision check(tb_frame seen);
    longint id = seen.trailer_id();
    tb_decision d;
    tb_frame want;
    string order_key;
    if (seen.framing_error) error($sformatf("framing error on port %0d", seen.port));
    if (seen.fcs_error) error($sformatf("bad FCS on port %0d: %s", seen.port, seen.describe()));
    if (id < 0) begin
      error($sformatf("frame without trailer on port %0d: %s", seen.port, seen.describe()));
      return null;
    end
    if (!expected[seen.port].exists(int'(id)) && tolerant.exists(int'(id))) begin
      if (tolerant_seen[seen.port].exists(int'(id)))
        error($sformatf("duplicate of frame %0d on port %0d", id, seen.port));
      tolerant_seen[seen.port][int'(id)] = 1'b1;
      tolerant_arrivals++;
      return null;
    end
    if (!expected[seen.port].exists(int'(id))) begin
      error($sformatf("unexpected frame on port %0d: %s", seen.port, seen.describe()));
      return null;
    end
    want = expected[seen.port][int'(id)];
    expected[seen.port].delete(int'(id));
    if (tolerant.exists(int'(id))) tolerant_seen[seen.port][int'(id)] = 1'b1;
    d = decisions[int'(id)];
    if (!want.same_bytes(seen))
      error($sformatf("port %0d id %0d content differs (%s)", seen.port, id, want.diff(seen)));
    order_key = $sformatf("%0d:%0d:%0d", d.in_port, seen.port, d.tclass);
    if (last_id.exists(order_key) && last_id[order_key] >= int'(id))
      error($sformatf("order: id %0d after id %0d (%s)", id, last_id[order_key], order_key));
    last_id[order_key] = int'(id);
    matched[seen.port]++;
    return d;
  endfunction

  function int missing(int port = -1);
    int n = 0;
    foreach (expected[p])
    foreach (expected[p][id]) if ((port < 0 || p == port) && !tolerant.exists(id)) n++;
    return n;
  endfunction

  // Tolerant frames from a port that reached no port at all
  function int lost(int in_port);
    int n = 0;
    foreach (tolerant[id]) begin
      bit arrived = 1'b0;
      if (!decisions.exists(id) || decisions[id].in_port != in_port) continue;
      foreach (tolerant_seen[p]) arrived |= tolerant_seen[p].exists(id);
      n += !arrived;
    end
    return n;
  endfunction

  function void report_missing(int limit = 10);
    int shown = 0;
    foreach (expected[p])
    foreach (expected[p][id])
    if (!tolerant.exists(id) && shown++ < limit)
      $display(
          "missing on port %0d: %s, ingress SFD at %0d ps, end at %0d ps",
          p,
          expected[p][id].describe(),
          decisions[id].frame.sfd_ps,
          decisions[id].frame.end_ps
      );
  endfunction
endclass
