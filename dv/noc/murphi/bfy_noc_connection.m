-- NoC connection protocol messages

const
  -- destination buffer per connection and sub-channel, in flits
  DST_DEPTH: 1;
  SRC_DEPTH: 1;

  -- longest burst in flits, up to MAX_LEN
  READ_LEN: 1;
  WRITE_LEN: 1;
  MAX_LEN: 2;

  -- outstanding bursts per direction at the requestor NI and at a controller
  NI_READS: 2;
  NI_WRITES: 1;
  CTRL_OUTSTANDING: 2;

  -- 1 lets a write burst take its W data from a later read
  COPY_WRITES: 1;

  -- sub-channels: request flow AR, AW, W, response flow R, B
  SUB_AR: 0;
  SUB_AW: 1;
  SUB_W: 2;
  SUB_R: 0;
  SUB_B: 1;

type
  chan_t: scalarset(2);
  id_t: scalarset(2);
  rslot_t: scalarset(NI_READS);
  wslot_t: scalarset(NI_WRITES);
  len_t: 1..MAX_LEN;
  read_len_t: 1..READ_LEN;
  write_len_t: 1..WRITE_LEN;
  index_t: 0..MAX_LEN-1;
  sent_t: 0..MAX_LEN;
  depth_t: 0..DST_DEPTH;
  sub_t: 0..2;
  subs_t: 0..3;
  rcount_t: 0..NI_READS;
  wcount_t: 0..NI_WRITES;
  ctrl_count_t: 0..CTRL_OUTSTANDING;
  feed_t: enum { FEED_NONE, FEED_WAIT_AR, FEED_WAIT_R, FEED_READY };

  -- queue entry, tagged with the burst of the scoreboard
  entry_t: record
    rtag: rslot_t;
    wtag: wslot_t;
    index: index_t;
    last: boolean;
  end;

  src_queue_t: record
    count: 0..SRC_DEPTH;
    entry: array [0..SRC_DEPTH-1] of entry_t;
  end;

  dst_queue_t: record
    count: depth_t;
    entry: array [0..DST_DEPTH-1] of entry_t;
  end;

  credit_t: array [sub_t] of depth_t;

  -- flit in the mesh, payload or credits only
  flit_t: record
    valid: boolean;
    credit_only: boolean;
    sub: sub_t;
    entry: entry_t;
    credits: credit_t;
  end;

  steer_t: record
    chan: chan_t;
    len: len_t;
  end;

  read_t: record
    live: boolean;
    id: id_t;
    chan: chan_t;
    len: len_t;
    got: index_t;
    feeds: boolean;
  end;

  write_t: record
    live: boolean;
    id: id_t;
    chan: chan_t;
    len: len_t;
    sent: sent_t;
    feed: feed_t;
  end;

  ctrl_write_t: record
    tag: wslot_t;
    len: len_t;
  end;

  mem_t: record
    ar_buf: dst_queue_t;
    aw_buf: dst_queue_t;
    w_buf: dst_queue_t;
    owed: credit_t;
    credit: credit_t;
    r_src: src_queue_t;
    b_src: src_queue_t;

    -- controller port behind the memory NI
    rd_queue: array [0..CTRL_OUTSTANDING-1] of rslot_t;
    rd_count: ctrl_count_t;
    rd_sent: index_t;
    wr_queue: array [0..CTRL_OUTSTANDING-1] of ctrl_write_t;
    wr_count: ctrl_count_t;
    wr_full: ctrl_count_t;
    wr_got: index_t;
  end;

var
  -- requestor NI
  running: boolean;
  ar_src: array [chan_t] of src_queue_t;
  aw_src: array [chan_t] of src_queue_t;
  w_src: array [chan_t] of src_queue_t;
  req_credit: array [chan_t] of credit_t;
  rsp_owed: array [chan_t] of credit_t;
  r_buf: array [chan_t] of dst_queue_t;
  b_buf: array [chan_t] of dst_queue_t;
  rd_count: array [id_t] of rcount_t;
  rd_chan: array [id_t] of chan_t;
  wr_count: array [id_t] of wcount_t;
  wr_chan: array [id_t] of chan_t;
  steer: array [0..NI_WRITES-1] of steer_t;
  steer_count: wcount_t;
  steer_sent: index_t;

  -- memory NIs and their controllers
  mem: array [chan_t] of mem_t;

  -- mesh, one flit per flow at most
  req_mesh: array [chan_t] of flit_t;
  rsp_mesh: array [chan_t] of flit_t;

  -- master scoreboard of accepted bursts
  rd: array [rslot_t] of read_t;
  wr: array [wslot_t] of write_t;
  rd_older: array [rslot_t] of array [rslot_t] of boolean;
  wr_older: array [wslot_t] of array [wslot_t] of boolean;

-- queues

procedure src_push(var q: src_queue_t; e: entry_t);
begin
  assert q.count < SRC_DEPTH "source queue overflow";
  q.entry[q.count] := e;
  q.count := q.count + 1;
end;

procedure src_pop(var q: src_queue_t);
begin
  for i: 0..SRC_DEPTH-1 do
    if i + 1 < q.count then q.entry[i] := q.entry[i + 1]; endif;
  endfor;
  undefine q.entry[q.count - 1];
  q.count := q.count - 1;
end;

procedure dst_push(var q: dst_queue_t; e: entry_t);
begin
  assert q.count < DST_DEPTH "destination buffer overflow";
  q.entry[q.count] := e;
  q.count := q.count + 1;
end;

procedure dst_pop(var q: dst_queue_t);
begin
  for i: 0..DST_DEPTH-1 do
    if i + 1 < q.count then q.entry[i] := q.entry[i + 1]; endif;
  endfor;
  undefine q.entry[q.count - 1];
  q.count := q.count - 1;
end;

procedure owe(var owed: credit_t; s: sub_t);
begin
  assert owed[s] < DST_DEPTH "more credits owed than the buffer depth";
  owed[s] := owed[s] + 1;
end;

-- helpers

function reads_live(): rcount_t;
var n: rcount_t;
begin
  n := 0;
  for t: rslot_t do
    if rd[t].live then n := n + 1; endif;
  endfor;
  return n;
end;

function writes_live(): wcount_t;
var n: wcount_t;
begin
  n := 0;
  for t: wslot_t do
    if wr[t].live then n := n + 1; endif;
  endfor;
  return n;
end;

function reads_open(): rcount_t;
var n: rcount_t;
begin
  n := 0;
  for i: id_t do n := n + rd_count[i]; endfor;
  return n;
end;

function writes_open(): wcount_t;
var n: wcount_t;
begin
  n := 0;
  for i: id_t do n := n + wr_count[i]; endfor;
  return n;
end;

function copy_pending(): boolean;
begin
  return exists t: wslot_t do wr[t].live & wr[t].feed != FEED_NONE endexists;
end;

function copy_waits_for_ar(): boolean;
begin
  return exists t: wslot_t do wr[t].live & wr[t].feed = FEED_WAIT_AR endexists;
end;

function w_data_ready(t: wslot_t): boolean;
begin
  return wr[t].feed = FEED_NONE | wr[t].feed = FEED_READY;
end;

function oldest_w_open(t: wslot_t): boolean;
begin
  return wr[t].live & wr[t].sent < wr[t].len
         & forall u: wslot_t do
             !(wr[u].live & wr[u].sent < wr[u].len & wr_older[u][t])
           endforall;
end;

function is_zero(c: credit_t): boolean;
begin
  return forall s: sub_t do c[s] = 0 endforall;
end;

function at_depth(c: credit_t; subs: subs_t): boolean;
begin
  return forall s: sub_t do s >= subs | c[s] = DST_DEPTH endforall;
end;

-- Idle is judged from the NoC's own state only, never from the scoreboard.
function idle(): boolean;
begin
  return reads_open() = 0 & writes_open() = 0 & steer_count = 0
         & forall c: chan_t do
             ar_src[c].count = 0 & aw_src[c].count = 0 & w_src[c].count = 0
             & r_buf[c].count = 0 & b_buf[c].count = 0
             & at_depth(req_credit[c], 3) & is_zero(rsp_owed[c])
             & mem[c].ar_buf.count = 0 & mem[c].aw_buf.count = 0 & mem[c].w_buf.count = 0
             & mem[c].r_src.count = 0 & mem[c].b_src.count = 0
             & at_depth(mem[c].credit, 2) & is_zero(mem[c].owed)
             & !req_mesh[c].valid & !rsp_mesh[c].valid
           endforall;
end;

-- flits

function req_head(c: chan_t; s: sub_t): boolean;
begin
  if s = SUB_AR then return ar_src[c].count > 0;
  elsif s = SUB_AW then return aw_src[c].count > 0;
  else return w_src[c].count > 0;
  endif;
end;

function rsp_head(c: chan_t; s: sub_t): boolean;
begin
  if s = SUB_R then return mem[c].r_src.count > 0;
  elsif s = SUB_B then return mem[c].b_src.count > 0;
  else return false;
  endif;
end;

function req_eligible(c: chan_t): boolean;
begin
  return exists s: sub_t do req_head(c, s) & req_credit[c][s] > 0 endexists;
end;

function rsp_eligible(c: chan_t): boolean;
begin
  return exists s: sub_t do rsp_head(c, s) & mem[c].credit[s] > 0 endexists;
end;

-- Build a flit that carries every credit owed on its connection.
procedure build(var f: flit_t; var owed: credit_t);
begin
  f.valid := true;
  f.credits := owed;
  for s: sub_t do owed[s] := 0; endfor;
end;

procedure add_credits(var counter: credit_t; credits: credit_t);
begin
  for s: sub_t do
    assert counter[s] + credits[s] <= DST_DEPTH "credit counter above the buffer depth";
    counter[s] := counter[s] + credits[s];
  endfor;
end;

-- requestor NI, AXI slave side

procedure accept_ar(t: rslot_t; ar_id: id_t; ar_chan: chan_t; ar_len: len_t);
var e: entry_t;
begin
  rd[t].live := true;
  rd[t].id := ar_id;
  rd[t].chan := ar_chan;
  rd[t].len := ar_len;
  rd[t].got := 0;
  rd[t].feeds := false;
  for u: rslot_t do
    rd_older[u][t] := rd[u].live & u != t;
    rd_older[t][u] := false;
  endfor;

  -- the first read after a copy burst's AW feeds its W data
  for w: wslot_t do
    if wr[w].live & wr[w].feed = FEED_WAIT_AR then
      wr[w].feed := FEED_WAIT_R;
      rd[t].feeds := true;
    endif;
  endfor;

  rd_count[ar_id] := rd_count[ar_id] + 1;
  rd_chan[ar_id] := ar_chan;
  undefine e;
  e.rtag := t;
  src_push(ar_src[ar_chan], e);
end;

procedure accept_aw(t: wslot_t; aw_id: id_t; aw_chan: chan_t; aw_len: len_t; aw_copy: boolean);
var e: entry_t;
begin
  wr[t].live := true;
  wr[t].id := aw_id;
  wr[t].chan := aw_chan;
  wr[t].len := aw_len;
  wr[t].sent := 0;
  if aw_copy then wr[t].feed := FEED_WAIT_AR; else wr[t].feed := FEED_NONE; endif;
  for u: wslot_t do
    wr_older[u][t] := wr[u].live & u != t;
    wr_older[t][u] := false;
  endfor;

  wr_count[aw_id] := wr_count[aw_id] + 1;
  wr_chan[aw_id] := aw_chan;
  steer[steer_count].chan := aw_chan;
  steer[steer_count].len := aw_len;
  steer_count := steer_count + 1;
  undefine e;
  e.wtag := t;
  src_push(aw_src[aw_chan], e);
end;

-- Take one W flit of the oldest accepted burst and steer it by the AW order.
procedure accept_w(t: wslot_t);
var e: entry_t;
var c: chan_t;
begin
  c := steer[0].chan;
  undefine e;
  e.wtag := t;
  e.index := wr[t].sent;
  e.last := wr[t].sent + 1 = wr[t].len;
  assert e.last = (steer_sent + 1 = steer[0].len) "WLAST where the AW length does not end";
  src_push(w_src[c], e);
  wr[t].sent := wr[t].sent + 1;

  if e.last then
    for i: 0..NI_WRITES-1 do
      if i + 1 < steer_count then steer[i] := steer[i + 1]; endif;
    endfor;
    undefine steer[steer_count - 1];
    steer_count := steer_count - 1;
    steer_sent := 0;
    if wr[t].feed = FEED_READY then wr[t].feed := FEED_NONE; endif;
  else
    steer_sent := steer_sent + 1;
  endif;
end;

-- requestor NI, R and B return

procedure retire_read(t: rslot_t);
begin
  rd_count[rd[t].id] := rd_count[rd[t].id] - 1;
  if rd_count[rd[t].id] = 0 then undefine rd_chan[rd[t].id]; endif;
  if rd[t].feeds then
    for w: wslot_t do
      if wr[w].live & wr[w].feed = FEED_WAIT_R then wr[w].feed := FEED_READY; endif;
    endfor;
  endif;
  rd[t].live := false;
  undefine rd[t].id;
  undefine rd[t].chan;
  undefine rd[t].len;
  undefine rd[t].got;
  rd[t].feeds := false;
  for u: rslot_t do
    rd_older[u][t] := false;
    rd_older[t][u] := false;
  endfor;
end;

procedure retire_write(t: wslot_t);
begin
  wr_count[wr[t].id] := wr_count[wr[t].id] - 1;
  if wr_count[wr[t].id] = 0 then undefine wr_chan[wr[t].id]; endif;
  wr[t].live := false;
  undefine wr[t].id;
  undefine wr[t].chan;
  undefine wr[t].len;
  undefine wr[t].sent;
  wr[t].feed := FEED_NONE;
  for u: wslot_t do
    wr_older[u][t] := false;
    wr_older[t][u] := false;
  endfor;
end;

procedure return_r(c: chan_t);
var e: entry_t;
var t: rslot_t;
begin
  e := r_buf[c].entry[0];
  t := e.rtag;
  assert rd[t].live & rd[t].chan = c "R flit of no outstanding read on this channel";
  assert forall u: rslot_t do !(rd[u].live & rd[u].id = rd[t].id & rd_older[u][t]) endforall
    "R data passes an older read of its ID";
  assert e.index = rd[t].got "R flits of a burst out of order";
  assert e.last = (e.index + 1 = rd[t].len) "RLAST where the burst does not end";

  if e.last then
    retire_read(t);
  else
    rd[t].got := rd[t].got + 1;
  endif;
  dst_pop(r_buf[c]);
  owe(rsp_owed[c], SUB_R);
end;

procedure return_b(c: chan_t);
var t: wslot_t;
begin
  t := b_buf[c].entry[0].wtag;
  assert wr[t].live & wr[t].chan = c "B of no outstanding write on this channel";
  assert forall u: wslot_t do !(wr[u].live & wr[u].id = wr[t].id & wr_older[u][t]) endforall
    "B passes an older write of its ID";
  assert wr[t].sent = wr[t].len "B before the burst's last W beat";
  retire_write(t);
  dst_pop(b_buf[c]);
  owe(rsp_owed[c], SUB_B);
end;

-- slot turns

procedure send_request(c: chan_t; s: sub_t);
var f: flit_t;
begin
  undefine f;
  build(f, rsp_owed[c]);
  f.credit_only := false;
  f.sub := s;
  req_credit[c][s] := req_credit[c][s] - 1;
  if s = SUB_AR then
    f.entry := ar_src[c].entry[0];
    src_pop(ar_src[c]);
  elsif s = SUB_AW then
    f.entry := aw_src[c].entry[0];
    src_pop(aw_src[c]);
  else
    f.entry := w_src[c].entry[0];
    src_pop(w_src[c]);
  endif;
  req_mesh[c] := f;
end;

procedure send_response(c: chan_t; s: sub_t);
var f: flit_t;
begin
  undefine f;
  build(f, mem[c].owed);
  f.credit_only := false;
  f.sub := s;
  mem[c].credit[s] := mem[c].credit[s] - 1;
  if s = SUB_R then
    f.entry := mem[c].r_src.entry[0];
    src_pop(mem[c].r_src);
  else
    f.entry := mem[c].b_src.entry[0];
    src_pop(mem[c].b_src);
  endif;
  rsp_mesh[c] := f;
end;

-- eject units

procedure eject_request(c: chan_t);
var f: flit_t;
var e: entry_t;
begin
  f := req_mesh[c];
  undefine req_mesh[c];
  req_mesh[c].valid := false;
  add_credits(mem[c].credit, f.credits);
  if !f.credit_only then
    e := f.entry;
    if f.sub = SUB_AR then
      assert rd[e.rtag].live & rd[e.rtag].chan = c "AR flit of no read to this channel";
      assert mem[c].ar_buf.count < DST_DEPTH "AR buffer overflow";
      dst_push(mem[c].ar_buf, e);
    elsif f.sub = SUB_AW then
      assert wr[e.wtag].live & wr[e.wtag].chan = c "AW flit of no write to this channel";
      assert mem[c].aw_buf.count < DST_DEPTH "AW buffer overflow";
      dst_push(mem[c].aw_buf, e);
    else
      assert wr[e.wtag].live & wr[e.wtag].chan = c "W flit at a channel other than its burst's";
      assert mem[c].w_buf.count < DST_DEPTH "W buffer overflow";
      dst_push(mem[c].w_buf, e);
    endif;
  endif;
end;

procedure eject_response(c: chan_t);
var f: flit_t;
var e: entry_t;
begin
  f := rsp_mesh[c];
  undefine rsp_mesh[c];
  rsp_mesh[c].valid := false;
  add_credits(req_credit[c], f.credits);
  if !f.credit_only then
    e := f.entry;
    if f.sub = SUB_R then
      assert rd[e.rtag].live & rd[e.rtag].chan = c "R flit of no read to this channel";
      assert r_buf[c].count < DST_DEPTH "R buffer overflow";
      dst_push(r_buf[c], e);
    elsif f.sub = SUB_B then
      assert wr[e.wtag].live & wr[e.wtag].chan = c "B flit of no write to this channel";
      assert b_buf[c].count < DST_DEPTH "B buffer overflow";
      dst_push(b_buf[c], e);
    else
      error "response flit of no response sub-channel";
    endif;
  endif;
end;

-- rules

-- While stopped, the NI takes AR only for an accepted AW whose W data is
-- incomplete, and the master then offers only the AR that feeds a copy.
ruleset t: rslot_t; i: id_t; c: chan_t; n: read_len_t do
  rule "requestor NI accepts AR"
    !rd[t].live
    & (running | steer_count > 0)
    & (running | copy_waits_for_ar())
    & reads_open() < NI_READS
    & ar_src[c].count < SRC_DEPTH
    & (rd_count[i] = 0 | rd_chan[i] = c)
  ==>
  begin
    accept_ar(t, i, c, n);
  end;
endruleset;

ruleset t: wslot_t; i: id_t; c: chan_t; n: write_len_t; copy: boolean do
  rule "requestor NI accepts AW"
    !wr[t].live & (!copy | (COPY_WRITES = 1 & !copy_pending()))
    & running
    & writes_open() < NI_WRITES
    & aw_src[c].count < SRC_DEPTH
    & (wr_count[i] = 0 | wr_chan[i] = c)
  ==>
  begin
    accept_aw(t, i, c, n, copy);
  end;
endruleset;

-- WREADY waits for the AW of the burst, so W never leads the steering entry.
ruleset t: wslot_t do
  rule "requestor NI accepts a W flit"
    oldest_w_open(t) & w_data_ready(t)
    & steer_count > 0
    & w_src[steer[0].chan].count < SRC_DEPTH
  ==>
  begin
    accept_w(t);
  end;
endruleset;

ruleset c: chan_t do
  rule "master takes an R flit"
    r_buf[c].count > 0
  ==>
  begin
    return_r(c);
  end;

  rule "master takes a B"
    b_buf[c].count > 0
  ==>
  begin
    return_b(c);
  end;
endruleset;

-- A flow sends its next flit only after its last one has left the mesh.
ruleset c: chan_t; s: sub_t do
  rule "request flow turn sends a flit"
    !req_mesh[c].valid & req_head(c, s) & req_credit[c][s] > 0
  ==>
  begin
    send_request(c, s);
  end;

  rule "response flow turn sends a flit"
    !rsp_mesh[c].valid & rsp_head(c, s) & mem[c].credit[s] > 0
  ==>
  begin
    send_response(c, s);
  end;
endruleset;

ruleset c: chan_t do
  rule "request flow turn sends credits only"
    !req_mesh[c].valid & !req_eligible(c) & !is_zero(rsp_owed[c])
  ==>
  var f: flit_t;
  begin
    undefine f;
    build(f, rsp_owed[c]);
    f.credit_only := true;
    req_mesh[c] := f;
  end;

  rule "response flow turn sends credits only"
    !rsp_mesh[c].valid & !rsp_eligible(c) & !is_zero(mem[c].owed)
  ==>
  var f: flit_t;
  begin
    undefine f;
    build(f, mem[c].owed);
    f.credit_only := true;
    rsp_mesh[c] := f;
  end;

  rule "request flit reaches the memory NI"
    req_mesh[c].valid
  ==>
  begin
    eject_request(c);
  end;

  rule "response flit reaches the requestor NI"
    rsp_mesh[c].valid
  ==>
  begin
    eject_response(c);
  end;
endruleset;

-- memory NI and controller

ruleset c: chan_t do
  rule "controller accepts AR"
    mem[c].ar_buf.count > 0 & mem[c].rd_count < CTRL_OUTSTANDING
  ==>
  begin
    mem[c].rd_queue[mem[c].rd_count] := mem[c].ar_buf.entry[0].rtag;
    if mem[c].rd_count = 0 then mem[c].rd_sent := 0; endif;
    mem[c].rd_count := mem[c].rd_count + 1;
    dst_pop(mem[c].ar_buf);
    owe(mem[c].owed, SUB_AR);
  end;

  rule "controller accepts AW"
    mem[c].aw_buf.count > 0 & mem[c].wr_count < CTRL_OUTSTANDING
  ==>
  var t: wslot_t;
  begin
    t := mem[c].aw_buf.entry[0].wtag;
    mem[c].wr_queue[mem[c].wr_count].tag := t;
    mem[c].wr_queue[mem[c].wr_count].len := wr[t].len;
    if mem[c].wr_full = mem[c].wr_count then mem[c].wr_got := 0; endif;
    mem[c].wr_count := mem[c].wr_count + 1;
    dst_pop(mem[c].aw_buf);
    owe(mem[c].owed, SUB_AW);
  end;

  -- The controller takes W only for a burst whose AW it has accepted.
  rule "controller takes a W flit"
    mem[c].w_buf.count > 0 & mem[c].wr_full < mem[c].wr_count
  ==>
  var e: entry_t;
  var burst: ctrl_write_t;
  begin
    e := mem[c].w_buf.entry[0];
    burst := mem[c].wr_queue[mem[c].wr_full];
    assert e.wtag = burst.tag & e.index = mem[c].wr_got "W flit of another burst at the controller";
    assert e.last = (e.index + 1 = burst.len) "WLAST where the burst does not end";
    if e.last then
      mem[c].wr_full := mem[c].wr_full + 1;
      if mem[c].wr_full < mem[c].wr_count then
        mem[c].wr_got := 0;
      else
        undefine mem[c].wr_got;
      endif;
    else
      mem[c].wr_got := mem[c].wr_got + 1;
    endif;
    dst_pop(mem[c].w_buf);
    owe(mem[c].owed, SUB_W);
  end;

  rule "controller returns an R flit"
    mem[c].rd_count > 0 & mem[c].r_src.count < SRC_DEPTH
  ==>
  var e: entry_t;
  var t: rslot_t;
  begin
    t := mem[c].rd_queue[0];
    undefine e;
    e.rtag := t;
    e.index := mem[c].rd_sent;
    e.last := mem[c].rd_sent + 1 = rd[t].len;
    src_push(mem[c].r_src, e);
    if e.last then
      for i: 0..CTRL_OUTSTANDING-2 do
        if i + 1 < mem[c].rd_count then mem[c].rd_queue[i] := mem[c].rd_queue[i + 1]; endif;
      endfor;
      undefine mem[c].rd_queue[mem[c].rd_count - 1];
      mem[c].rd_count := mem[c].rd_count - 1;
      if mem[c].rd_count = 0 then
        undefine mem[c].rd_sent;
      else
        mem[c].rd_sent := 0;
      endif;
    else
      mem[c].rd_sent := mem[c].rd_sent + 1;
    endif;
  end;

  rule "controller returns a B"
    mem[c].wr_full > 0 & mem[c].b_src.count < SRC_DEPTH
  ==>
  var e: entry_t;
  begin
    undefine e;
    e.wtag := mem[c].wr_queue[0].tag;
    src_push(mem[c].b_src, e);
    for i: 0..CTRL_OUTSTANDING-2 do
      if i + 1 < mem[c].wr_count then mem[c].wr_queue[i] := mem[c].wr_queue[i + 1]; endif;
    endfor;
    undefine mem[c].wr_queue[mem[c].wr_count - 1];
    mem[c].wr_count := mem[c].wr_count - 1;
    mem[c].wr_full := mem[c].wr_full - 1;
  end;
endruleset;

-- run control

rule "software clears RUN"
  running
==>
begin
  running := false;
end;

-- A rewritten table may drop any flit still in the mesh, so a restart drops
-- them here. Idle leaves none.
rule "software sets RUN while stopped and idle"
  !running & idle()
==>
begin
  for c: chan_t do
    undefine req_mesh[c];
    req_mesh[c].valid := false;
    undefine rsp_mesh[c];
    rsp_mesh[c].valid := false;
  endfor;
  running := true;
end;

startstate
begin
  undefine ar_src;
  undefine aw_src;
  undefine w_src;
  undefine r_buf;
  undefine b_buf;
  undefine mem;
  undefine steer;
  undefine rd;
  undefine wr;

  running := true;
  for c: chan_t do
    req_mesh[c].valid := false;
    rsp_mesh[c].valid := false;
    ar_src[c].count := 0;
    aw_src[c].count := 0;
    w_src[c].count := 0;
    r_buf[c].count := 0;
    b_buf[c].count := 0;
    for s: sub_t do
      req_credit[c][s] := DST_DEPTH;
      rsp_owed[c][s] := 0;
      mem[c].owed[s] := 0;
      if s < 2 then mem[c].credit[s] := DST_DEPTH; else mem[c].credit[s] := 0; endif;
    endfor;
    mem[c].ar_buf.count := 0;
    mem[c].aw_buf.count := 0;
    mem[c].w_buf.count := 0;
    mem[c].r_src.count := 0;
    mem[c].b_src.count := 0;
    mem[c].rd_count := 0;
    mem[c].wr_count := 0;
    mem[c].wr_full := 0;
  endfor;
  for i: id_t do
    rd_count[i] := 0;
    wr_count[i] := 0;
  endfor;
  steer_count := 0;
  steer_sent := 0;

  for t: rslot_t do
    rd[t].live := false;
    rd[t].feeds := false;
    for u: rslot_t do rd_older[t][u] := false; endfor;
  endfor;
  for t: wslot_t do
    wr[t].live := false;
    wr[t].feed := FEED_NONE;
    for u: wslot_t do wr_older[t][u] := false; endfor;
  endfor;
end;

-- invariants

-- payload of the sub-channel in its own flow plus its credits in the other
function in_flight(own: flit_t; other: flit_t; s: sub_t): 0..DST_DEPTH+1;
var n: 0..DST_DEPTH+1;
begin
  n := 0;
  if own.valid then
    if !own.credit_only then
      if own.sub = s then n := 1; endif;
    endif;
  endif;
  if other.valid then
    n := n + other.credits[s];
  endif;
  return n;
end;

function req_occupied(c: chan_t; s: sub_t): depth_t;
begin
  if s = SUB_AR then return mem[c].ar_buf.count;
  elsif s = SUB_AW then return mem[c].aw_buf.count;
  else return mem[c].w_buf.count;
  endif;
end;

function rsp_occupied(c: chan_t; s: sub_t): depth_t;
begin
  if s = SUB_R then return r_buf[c].count; else return b_buf[c].count; endif;
end;

invariant "request credits conserved"
  forall c: chan_t do forall s: sub_t do
    req_credit[c][s] + in_flight(req_mesh[c], rsp_mesh[c], s) + req_occupied(c, s) + mem[c].owed[s]
    = DST_DEPTH
  endforall endforall;

invariant "response credits conserved"
  forall c: chan_t do forall s: sub_t do
    s = 2
    | mem[c].credit[s] + in_flight(rsp_mesh[c], req_mesh[c], s) + rsp_occupied(c, s) + rsp_owed[c][s]
      = DST_DEPTH
  endforall endforall;

function reads_of(i: id_t): rcount_t;
var n: rcount_t;
begin
  n := 0;
  for t: rslot_t do
    if rd[t].live then
      if rd[t].id = i then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function writes_of(i: id_t): wcount_t;
var n: wcount_t;
begin
  n := 0;
  for t: wslot_t do
    if wr[t].live then
      if wr[t].id = i then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

invariant "NI outstanding counts match the accepted bursts"
  forall i: id_t do rd_count[i] = reads_of(i) & wr_count[i] = writes_of(i) endforall;

invariant "nothing accepted is outstanding at idle"
  idle() -> (reads_live() = 0 & writes_live() = 0);


