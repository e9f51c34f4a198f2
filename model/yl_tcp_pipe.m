-- yl_tcp_state event pipeline

const
  SEQ: 4;
  HALF: 2;
  WMAX: 1;
  RWND: 2;
  ISS: 3;

type
  seq_t: 0..SEQ-1;
  wnd_t: 0..WMAX;
  avail_t: -HALF..HALF-1;

  st_t: enum {CLOSED, SYN_SENT, ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2,
              CLOSING, TIME_WAIT, CLOSE_WAIT, LAST_ACK};

  -- injected work, in the order one session drains it
  kind_t: enum {K_ABORT, K_CLOSE, K_FIN, K_TWAIT, K_RTO};

  rxk_t: enum {R_ACK, R_DATA, R_FIN, R_RST, R_SYNACK};

  ctl_t: enum {C_NONE, C_DATA, C_SYN, C_FIN, C_RST, C_ACK};

  side_t: enum {S_NONE, S_NOTE, S_GRANT, S_COMMIT, S_OPEN, S_CLOSE, S_ABORT,
                S_RTO, S_TWAIT};

  -- fields written by the event pipeline
  efld_t: record
    st: st_t;
    una: seq_t;
    wnd: wnd_t;
    rcv: seq_t;
    cp: boolean;
  end;

  -- requests owed, one bit per kind
  owe_t: record
    ack: boolean;
    syn: boolean;
    fin: boolean;
    rst: boolean;
  end;

  -- fields written by the send port
  sfld_t: record
    nxt: seq_t;
    fs: boolean;
  end;

  rx_t: record
    k: rxk_t;
    seq: seq_t;
    ack: seq_t;
    wnd: wnd_t;
    ok: boolean;
  end;

  -- compare register: what the compare stage read, and the note it saw
  chk_t: record
    ev: rx_t;
    e: efld_t;
    s: sfld_t;
    nxt_eff: seq_t;
  end;

  inj_t: record
    valid: boolean;
    kind: kind_t;
  end;

  flight_t: record
    valid: boolean;
    kind: ctl_t;
    seq: seq_t;
  end;

var
  -- session registers
  ef: efld_t;
  sf: sfld_t;
  ow: owe_t;
  tail: seq_t;
  avail: avail_t;
  pend: array [kind_t] of boolean;

  -- receive pipeline
  hdr_valid: boolean;
  hdr: rx_t;
  pre_valid: boolean;
  late_valid: boolean;
  late_ok: boolean;
  chk: chk_t;
  inj: inj_t;

  -- atomic reference
  rf: efld_t;
  rs: sfld_t;
  ro: owe_t;
  rtail: seq_t;
  rs_before: sfld_t;
  note_last: boolean;
  late_last: boolean;
  write_last: boolean;

  -- environment
  flight: flight_t;

-- sequence arithmetic
function add(a: seq_t; b: 0..2*SEQ): seq_t;
begin
  return (a + b) % SEQ;
end;

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (b + SEQ - a) % SEQ;
end;

function lt(a: seq_t; b: seq_t): boolean;
begin
  return dist(b, a) >= HALF;
end;

function le(a: seq_t; b: seq_t): boolean;
begin
  return !lt(b, a);
end;

function signed(d: seq_t): avail_t;
begin
  if d >= HALF then
    return d - SEQ;
  else
    return d;
  endif;
end;

function sync(st: st_t): boolean;
begin
  return st != CLOSED & st != SYN_SENT;
end;

function datastate(st: st_t): boolean;
begin
  return st = ESTABLISHED | st = CLOSE_WAIT;
end;

function effective(st: st_t; fs: boolean): st_t;
begin
  if fs & st = ESTABLISHED then
    return FIN_WAIT_1;
  elsif fs & st = CLOSE_WAIT then
    return LAST_ACK;
  else
    return st;
  endif;
end;

procedure clear_owe(var r: owe_t);
begin
  r.ack := false;
  r.syn := false;
  r.fin := false;
  r.rst := false;
end;

procedure go_closed(var e: efld_t);
begin
  e.st := CLOSED;
  undefine e.una;
  undefine e.wnd;
  undefine e.rcv;
  e.cp := false;
end;

-- one receive event applied atomically
procedure step_rx(var e: efld_t; nxt: seq_t; fs: boolean; ev: rx_t; var r: owe_t);
var
  st: st_t;
  old: st_t;
  d: seq_t;
  inwin: boolean;
  len: 0..1;
  fin: boolean;
  acksyn: boolean;
begin
  clear_owe(r);
  old := effective(e.st, fs);
  st := old;
  len := (ev.k = R_DATA) ? 1 : 0;
  fin := ev.k = R_FIN;

  if st = CLOSED then
    -- nothing to do
  elsif st = SYN_SENT then
    acksyn := ev.ack = add(e.una, 1) & nxt != e.una;
    if !ev.ok then
      -- dropped
    elsif ev.k = R_RST then
      if acksyn then
        go_closed(e);
        st := CLOSED;
      endif;
    elsif ev.ack != add(e.una, 1) then
      r.rst := true;
    elsif ev.k = R_SYNACK & acksyn then
      e.una := ev.ack;
      e.rcv := add(ev.seq, 1);
      e.wnd := ev.wnd;
      st := ESTABLISHED;
    endif;
  elsif !ev.ok then
    r.ack := true;
  else
    d := dist(e.rcv, ev.seq);
    inwin := (len > 0 | fin) ? d = 0 : d < RWND;
    if ev.k = R_RST then
      if st = TIME_WAIT then
        -- dropped
      elsif d = 0 then
        go_closed(e);
        st := CLOSED;
      elsif d < RWND then
        r.ack := true;
      endif;
    elsif ev.k = R_SYNACK then
      r.ack := true;
    elsif !inwin then
      r.ack := true;
    elsif lt(nxt, ev.ack) then
      r.ack := true;
    else
      if le(e.una, ev.ack) then
        e.wnd := ev.wnd;
        if lt(e.una, ev.ack) then
          e.una := ev.ack;
        endif;
      endif;
      if fs & e.una = nxt then
        if st = FIN_WAIT_1 then
          st := FIN_WAIT_2;
        elsif st = CLOSING then
          st := TIME_WAIT;
        elsif st = LAST_ACK then
          go_closed(e);
          st := CLOSED;
        endif;
      endif;
      if len > 0 & st != CLOSED then
        if old = ESTABLISHED | old = FIN_WAIT_1 | old = FIN_WAIT_2 then
          e.rcv := add(e.rcv, 1);
        else
          r.ack := true;
        endif;
      endif;
      if fin & st != CLOSED then
        if old = ESTABLISHED | old = FIN_WAIT_1 | old = FIN_WAIT_2 then
          e.rcv := add(e.rcv, 1);
          if st = ESTABLISHED then
            st := CLOSE_WAIT;
          elsif st = FIN_WAIT_1 then
            st := CLOSING;
          else
            st := TIME_WAIT;
          endif;
        endif;
      endif;
    endif;
  endif;
  e.st := st;
end;

-- one injected event applied atomically
procedure step_inj(var e: efld_t; nxt: seq_t; fs: boolean; k: kind_t; var r: owe_t);
var
  st: st_t;
begin
  clear_owe(r);
  st := effective(e.st, fs);
  switch k
  case K_ABORT:
    if st = TIME_WAIT then
      go_closed(e);
      st := CLOSED;
    elsif st != CLOSED then
      r.rst := sync(st);
      go_closed(e);
      st := CLOSED;
    endif;
  case K_CLOSE:
    if st = SYN_SENT then
      go_closed(e);
      st := CLOSED;
    elsif datastate(st) then
      e.cp := true;
    endif;
  case K_FIN:
  case K_TWAIT:
    if st = TIME_WAIT then
      go_closed(e);
      st := CLOSED;
    endif;
  case K_RTO:
    if st = SYN_SENT & nxt != e.una then
      r.syn := true;
    elsif fs & (st = FIN_WAIT_1 | st = CLOSING | st = LAST_ACK) then
      r.fin := true;
    endif;
  endswitch;
  e.st := st;
end;

-- send port
procedure apply_note(var s: sfld_t; var o: owe_t; f: flight_t);
begin
  switch f.kind
  case C_DATA:
    s.nxt := add(f.seq, 1);
  case C_SYN:
    s.nxt := add(f.seq, 1);
    o.syn := false;
  case C_FIN:
    s.nxt := add(f.seq, 1);
    s.fs := true;
    o.fin := false;
  case C_RST:
    o.rst := false;
  case C_ACK:
    o.ack := false;
  else
  endswitch;
end;

-- a raised request wins over a note of the same edge
procedure apply_raise(var o: owe_t; r: owe_t);
begin
  o.ack := o.ack | r.ack;
  o.syn := o.syn | r.syn;
  o.fin := o.fin | r.fin;
  o.rst := o.rst | r.rst;
end;

procedure open_fields(var e: efld_t; var o: owe_t; var s: sfld_t; var t: seq_t);
begin
  e.st := SYN_SENT;
  e.una := ISS;
  e.wnd := 0;
  undefine e.rcv;
  e.cp := false;
  clear_owe(o);
  o.syn := true;
  s.nxt := ISS;
  s.fs := false;
  t := add(ISS, 1);
end;

function window(e: efld_t; s: sfld_t): avail_t;
begin
  return signed(dist(s.nxt, add(e.una, e.wnd)));
end;

-- requests seen by the scheduler
function data_req(): boolean;
begin
  return datastate(ef.st) & !sf.fs & sf.nxt != tail & avail >= 1;
end;

function ctl_kind(): ctl_t;
begin
  if ow.rst then
    return C_RST;
  elsif ef.st = SYN_SENT & ow.syn then
    return C_SYN;
  elsif (ef.cp & datastate(ef.st) & !sf.fs & sf.nxt = tail) | (sync(ef.st) & ow.fin) then
    return C_FIN;
  elsif sync(ef.st) & ow.ack then
    return C_ACK;
  else
    return C_NONE;
  endif;
end;

-- one command or expiry at a time, beside the FIN note
function host_pend(): boolean;
begin
  return pend[K_ABORT] | pend[K_CLOSE] | pend[K_TWAIT] | pend[K_RTO];
end;

function any_pend(): boolean;
begin
  return exists k: kind_t do pend[k] endexists;
end;

-- one clock cycle
procedure cycle(evv: boolean; hv: boolean; eev: rx_t; hev: rx_t; side: side_t);
var
  cev: rx_t;
  wlate: boolean;
  wdirect: boolean;
  wr: boolean;
  wok: boolean;
  latenow: boolean;
  chkhdr: boolean;
  chkv: boolean;
  stale: boolean;
  nchk: chk_t;
  opened: boolean;
  nv: boolean;
  nf: flight_t;
  sn: sfld_t;
  on: owe_t;
  enew: efld_t;
  rnew: efld_t;
  er: owe_t;
  rr: owe_t;
  fresh: boolean;
  seen: sfld_t;
  injx: boolean;
  busy: boolean;
  pk: kind_t;
  found: boolean;
  adv: boolean;
  nav: avail_t;
  tmp_o: owe_t;
  tmp_t: seq_t;
begin
  opened := side = S_OPEN;
  nv := side = S_NOTE;
  sn := sf;
  on := ow;
  if nv then
    nf := flight;
    apply_note(sn, on, nf);
  endif;

  -- write of this cycle
  wlate := late_valid;
  wdirect := evv & pre_valid;
  wr := wlate | wdirect;
  wok := wlate ? late_ok : (evv & eev.ok);
  latenow := evv & !pre_valid;
  assert !(latenow & wlate) "late event right behind a late event";

  -- the reference decides freshness by the stated rule
  if evv then
    fresh := hdr_valid & !late_last & !write_last;
    assert fresh = wdirect "event written in a cycle the rules do not give";
    if hdr_valid then
      assert eev.k = hdr.k & eev.seq = hdr.seq & eev.ack = hdr.ack & eev.wnd = hdr.wnd
        "event differs from its header";
    endif;
  endif;

  -- compare of this cycle
  chkhdr := !latenow & (hv | (hdr_valid & !evv));
  chkv := latenow | chkhdr;
  stale := wr;
  if chkv then
    if latenow then
      nchk.ev := eev;
    elsif hv then
      nchk.ev := hev;
    else
      nchk.ev := hdr;
    endif;
    if opened then
      open_fields(nchk.e, tmp_o, nchk.s, tmp_t);
    else
      nchk.e := ef;
      nchk.s := sf;
    endif;
    nchk.nxt_eff := (nv & !opened) ? sn.nxt : nchk.s.nxt;
  endif;

  -- apply stage
  busy := hdr_valid | hv | latenow | late_valid;
  injx := !wr & inj.valid & !busy;
  clear_owe(er);
  if wr then
    assert chk.e = ef | opened "compare result older than the session";
    enew := chk.e;
    cev := chk.ev;
    cev.ok := wok;
    step_rx(enew, chk.s.nxt, chk.s.fs, cev, er);
    if datastate(enew.st) then
      nav := signed(dist(chk.nxt_eff, add(enew.una, enew.wnd)));
      if nv then
        nav := signed((nav + SEQ - dist(sf.nxt, sn.nxt)) % SEQ);
      endif;
    endif;
  elsif injx then
    assert pend[inj.kind] "injected work without its pending bit";
    enew := ef;
    step_inj(enew, sf.nxt, sf.fs, inj.kind, er);
  endif;

  -- reference, applied in the stated order
  clear_owe(rr);
  if wr then
    seen := note_last ? rs_before : rs;
    rnew := rf;
    if wlate then
      step_rx(rnew, seen.nxt, seen.fs, chk.ev, rr);
    else
      step_rx(rnew, seen.nxt, seen.fs, eev, rr);
    endif;
    rf := rnew;
  elsif injx then
    rnew := rf;
    step_inj(rnew, rs.nxt, rs.fs, inj.kind, rr);
    rf := rnew;
  endif;
  note_last := false;
  undefine rs_before;
  if nv then
    rs_before := rs;
    note_last := true;
    apply_note(rs, ro, nf);
  endif;
  apply_raise(ro, rr);

  -- an ACK that moves snd_una drops the RTO expiry
  adv := false;
  if wr then
    if ef.st != CLOSED & enew.st != CLOSED then
      adv := enew.una != ef.una;
    endif;
  endif;

  -- pipeline registers
  if opened then
    open_fields(ef, ow, sf, tail);
    open_fields(rf, ro, rs, rtail);
    for k: kind_t do
      pend[k] := false;
    endfor;
    avail := 0;
    undefine inj;
    inj.valid := false;
  else
    ow := on;
    if wr | injx then
      ef := enew;
      apply_raise(ow, er);
      if wr & datastate(enew.st) then
        avail := nav;
      elsif !datastate(enew.st) then
        undefine avail;
      endif;
    endif;
    if nv then
      if !wr & datastate(ef.st) then
        avail := signed((avail + SEQ - dist(sf.nxt, sn.nxt)) % SEQ);
      endif;
      sf := sn;
      if nf.kind = C_FIN then
        pend[K_FIN] := true;
      endif;
    endif;
    if injx then
      pend[inj.kind] := false;
    endif;
    if adv then
      pend[K_RTO] := false;
    endif;

    -- pick the next injection, or retry one a write displaced
    if inj.valid & wr & !busy & !(adv & inj.kind = K_RTO) then
      -- retried
    else
      found := false;
      for k: kind_t do
        if !found & pend[k] then
          found := true;
          pk := k;
        endif;
      endfor;
      if found & !busy then
        inj.valid := true;
        inj.kind := pk;
      else
        undefine inj;
        inj.valid := false;
      endif;
    endif;
  endif;

  -- side inputs
  switch side
  case S_NOTE:
    undefine flight;
    flight.valid := false;
  case S_GRANT:
    flight.valid := true;
    if data_req() then
      flight.kind := C_DATA;
      flight.seq := sf.nxt;
    else
      flight.kind := ctl_kind();
      switch flight.kind
      case C_SYN:
        flight.seq := ef.una;
      case C_FIN:
        -- the model holds the FIN until the data is acknowledged
        if ef.una = sf.nxt then
          flight.seq := tail;
        else
          undefine flight;
          flight.valid := false;
        endif;
      case C_NONE:
        undefine flight;
        flight.valid := false;
      else
        flight.seq := sf.nxt;
      endswitch;
    endif;
  case S_COMMIT:
    assert !sf.fs "commit after FIN";
    tail := add(tail, 1);
    rtail := tail;
  case S_CLOSE:
    pend[K_CLOSE] := true;
  case S_ABORT:
    pend[K_ABORT] := true;
  case S_RTO:
    pend[K_RTO] := true;
  case S_TWAIT:
    pend[K_TWAIT] := true;
  else
  endswitch;

  -- receive pipeline registers
  if hv then
    hdr_valid := true;
    hdr := hev;
  elsif evv then
    hdr_valid := false;
    undefine hdr;
  endif;
  pre_valid := chkhdr & !stale;
  late_valid := latenow;
  late_ok := latenow & eev.ok;
  if chkv then
    chk := nchk;
  else
    undefine chk;
  endif;
  late_last := latenow;
  write_last := wr;
end;

-- header shapes: the verdict is not known yet
procedure make_hdr(var e: rx_t; k: rxk_t; so: 0..1; a: 0..2; w: wnd_t);
var
  base: seq_t;
begin
  e.k := k;
  base := (ef.st = SYN_SENT | ef.st = CLOSED) ? 0 : ef.rcv;
  e.seq := add(base, so);
  e.ack := add(ef.una, a);
  e.wnd := w;
  undefine e.ok;
end;

function shape_ok(k: rxk_t; so: 0..1; w: wnd_t): boolean;
begin
  return k != R_FIN & (k = R_ACK | k = R_SYNACK | w = 0) & (k != R_SYNACK | ef.st = SYN_SENT) &
         (so = 0 | k = R_RST);
end;

ruleset k: rxk_t; so: 0..1; a: 0..2; w: wnd_t do
  rule "header"
    ef.st != CLOSED & !hdr_valid & shape_ok(k, so, w)
  ==>
  var
    e: rx_t;
    h: rx_t;
  begin
    undefine e;
    make_hdr(h, k, so, a, w);
    cycle(false, true, e, h, S_NONE);
  endrule;
endruleset;

ruleset k: rxk_t; so: 0..1; a: 0..2; w: wnd_t; ok: boolean do
  rule "event without a header"
    ef.st != CLOSED & !hdr_valid & !late_valid & shape_ok(k, so, w) & (ok | k = R_DATA)
  ==>
  var
    e: rx_t;
    h: rx_t;
  begin
    undefine h;
    make_hdr(e, k, so, a, w);
    e.ok := ok;
    cycle(true, false, e, h, S_NONE);
  endrule;
endruleset;

ruleset ok: boolean; side: side_t; nh: 0..1 do
  rule "event of the waiting header"
    hdr_valid & !late_valid & (ok | hdr.k = R_DATA) & (nh = 0 | ef.st != CLOSED) &
    (side = S_NONE | (side = S_NOTE & flight.valid))
  ==>
  var
    e: rx_t;
    h: rx_t;
  begin
    e := hdr;
    e.ok := ok;
    undefine h;
    if nh = 0 then
      cycle(true, false, e, h, side);
    else
      -- the next header in the cycle of this event
      make_hdr(h, R_ACK, 0, 1, 1);
      cycle(true, true, e, h, side);
    endif;
  endrule;
endruleset;

ruleset side: side_t do
  rule "free cycle"
    (side != S_NOTE | flight.valid) &
    (side != S_GRANT | !flight.valid) &
    (side != S_COMMIT | (ef.st = ESTABLISHED & !ef.cp & !sf.fs & tail = sf.nxt &
                         tail = add(ISS, 1))) &
    (side != S_OPEN | (ef.st = CLOSED & !any_pend() & !flight.valid & !hdr_valid &
                       !late_valid & !ow.rst)) &
    (side != S_CLOSE | (ef.st != CLOSED & !host_pend())) &
    (side != S_ABORT | (ef.st != CLOSED & !host_pend())) &
    (side != S_RTO | (ef.st != CLOSED & !host_pend() & ef.una != sf.nxt)) &
    (side != S_TWAIT | (ef.st = TIME_WAIT & !host_pend()))
  ==>
  var
    e: rx_t;
    h: rx_t;
  begin
    undefine e;
    undefine h;
    cycle(false, false, e, h, side);
  endrule;
endruleset;

startstate "reset"
begin
  undefine ef;
  ef.st := CLOSED;
  ef.cp := false;
  undefine sf;
  sf.fs := false;
  clear_owe(ow);
  undefine tail;
  undefine avail;
  for k: kind_t do
    pend[k] := false;
  endfor;
  hdr_valid := false;
  undefine hdr;
  pre_valid := false;
  late_valid := false;
  late_ok := false;
  undefine chk;
  undefine inj;
  inj.valid := false;
  rf := ef;
  rs := sf;
  ro := ow;
  undefine rtail;
  undefine rs_before;
  note_last := false;
  late_last := false;
  write_last := false;
  undefine flight;
  flight.valid := false;
end;

-- invariants
invariant "pipeline equals reference"
  ef = rf & ow = ro & (ef.st = CLOSED | (sf = rs & tail = rtail));

invariant "snd_una <= snd_nxt <= commit tail"
  ef.st = CLOSED | ef.st = TIME_WAIT |
  (le(ef.una, sf.nxt) & le(sf.nxt, add(tail, sf.fs ? 1 : 0)));

invariant "usable window matches snd_una + snd_wnd - snd_nxt"
  !datastate(ef.st) | avail = window(ef, sf);
