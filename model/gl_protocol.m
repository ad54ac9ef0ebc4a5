-- SIZES
const
  NumCaches: 2;  -- three caches do not fit the time limit with two lines
  NumAddrs:  2;
  ReqDepth:  2;  -- REQ flits of one line from one cache: an Evict and the read behind it

-- SWITCHES, each rule can be turned off to reproduce its counterexample
  EvictFirst:     true;  -- a read waits behind the queued Evict of its line
  UpgradePin:     true;  -- a line with an open Upgrade is never a victim
  ScPastSnoop:    true;  -- an SC with its reservation locks while a snoop waits
  AckAfterWrite:  true;  -- CompAck for Comp leaves after M is written
  EvictWaitsBusy: true;  -- the home takes an Evict only on an idle line
  PassedToMemory: true;  -- data passed on a ReadShared is written to memory
  SnoopFill:      true;  -- snoops see the fill buffer
  ConvertUpgrade: true;  -- a snoop that removes an upgrading line converts it
  StaleCleanPin:  true;  -- a snoop that removes a WriteClean line makes it stale

-- TYPES
type
  cache_t: scalarset(NumCaches);
  addr_t:  scalarset(NumAddrs);
  req_slot_t: 0..ReqDepth-1;
  req_count_t: 0..ReqDepth;

  state_e:   enum { StI, StS, StE, StO, StM };
  mshr_e:    enum { MshrNone, MshrRead, MshrReadUnique, MshrUpgrade, MshrConverted };
  victim_e:  enum { VicNone, VicWriteBack, VicWriteClean };
  req_e:     enum { ReqReadShared, ReqReadUnique, ReqUpgrade, ReqWriteBack, ReqWriteClean, ReqEvict };
  snp_e:     enum { SnpNone, SnpShared, SnpUnique, SnpInvalid };
  rsp_out_e: enum { RspOutNone, RspSnpResp, RspCompAck };
  rsp_in_e:  enum { RspInNone, RspComp, RspWbGo, RspWbStale };
  dat_out_e: enum { DatOutNone, DatWbData, DatSnpData };
  dir_e:     enum { DirNone, DirShared, DirOwner };
  busy_e:    enum { HomeIdle, HomeSnoop, HomeWaitAck, HomeWaitData };

  -- one line in one cache
  line_t: record
    state:        state_e;
    fresh:        boolean;   -- holds the latest write; defined while state /= StI or owing
    owing:        boolean;   -- SnpData answered but not yet sent
    comp_late:    boolean;   -- Comp acknowledged, M not yet written (AckAfterWrite off)
    mshr:         mshr_e;
    fill_valid:   boolean;   -- fill buffer entry waiting install
    fill_state:   state_e;
    fill_fresh:    boolean;
    victim:       victim_e;  -- victim buffer entry
    victim_stale: boolean;
    victim_fresh:  boolean;   -- WriteBack only; WriteClean reads the way at WbGo
  end;

  -- the six links of one cache, one line's share
  link_t: record
    req:          array[req_slot_t] of req_e;
    req_count:    req_count_t;
    snp:          snp_e;
    rsp_out:      rsp_out_e;
    rsp_state:    state_e;   -- SnpResp final state
    rsp_data:     boolean;   -- SnpResp data follows
    rsp_in:       rsp_in_e;
    dat_out:      dat_out_e;
    dat_out_fresh: boolean;
    dat_in:       boolean;
    dat_grant:    state_e;
    dat_error:    boolean;
    dat_fresh:     boolean;
  end;

  -- one line at the home
  home_t: record
    dir:        array[cache_t] of dir_e;
    mem_fresh:  boolean;     -- memory holds the latest write
    busy:       busy_e;
    requester:  cache_t;
    op:         req_e;
    comp:       boolean;     -- upgrade from a holder, answered with Comp
    snp_wait:   array[cache_t] of boolean;
    data_wait:  array[cache_t] of boolean;
    buf_valid:  boolean;
    buf_fresh:   boolean;
    buf_passed: boolean;     -- the owner answered I with data
  end;

  -- LR reservation and hold window of one cache
  resv_t: record
    valid:      boolean;
    addr:       addr_t;
    hold:       boolean;
    sc_waiting: boolean;
  end;

var
  line:   array[cache_t] of array[addr_t] of line_t;
  link:   array[cache_t] of array[addr_t] of link_t;
  home:   array[addr_t] of home_t;
  resv:   array[cache_t] of resv_t;

-- HELPERS
function Valid(s: state_e): boolean;
begin
  return s != StI;
end;

function Unique(s: state_e): boolean;
begin
  return s = StE | s = StM;
end;

function Dirty(s: state_e): boolean;
begin
  return s = StO | s = StM;
end;

-- the state a cache holds for the line, in its way or in its fill buffer
function Cached(c: cache_t; a: addr_t): state_e;
begin
  if line[c][a].fill_valid then
    return line[c][a].fill_state;
  end;
  return line[c][a].state;
end;

function Hold_On(c: cache_t; a: addr_t): boolean;
begin
  return resv[c].hold & resv[c].addr = a;
end;

-- a snoop is parked on a held line
function Snoop_Waits(c: cache_t): boolean;
begin
  return exists a: addr_t do link[c][a].snp != SnpNone & Hold_On(c, a) end;
end;

-- every other copy of the line is now older than the one written
procedure Store_Write(c: cache_t; a: addr_t);
begin
  home[a].mem_fresh := false;
  if home[a].buf_valid then
    home[a].buf_fresh := false;
  end;
  for o: cache_t do
    if o != c then
      if !isundefined(line[o][a].fresh) then
        line[o][a].fresh := false;
      end;
      if !isundefined(line[o][a].fill_fresh) then
        line[o][a].fill_fresh := false;
      end;
      if !isundefined(line[o][a].victim_fresh) then
        line[o][a].victim_fresh := false;
      end;
      if !isundefined(link[o][a].dat_fresh) then
        link[o][a].dat_fresh := false;
      end;
    end;
    if !isundefined(link[o][a].dat_out_fresh) then
      link[o][a].dat_out_fresh := false;
    end;
  end;
  line[c][a].state := StM;
  line[c][a].fresh := true;
end;

function Open(c: cache_t; a: addr_t): boolean;
begin
  return line[c][a].mshr != MshrNone | line[c][a].fill_valid | line[c][a].victim != VicNone;
end;

-- a cache starts no request while another of its lines is open, has a request in flight
-- or owes snoop data, which bounds the state space
function Busy_Elsewhere(c: cache_t; a: addr_t): boolean;
begin
  return exists b: addr_t do
    b != a & (Open(c, b) | link[c][b].req_count > 0 | line[c][b].owing)
  end;
end;

function May_Open(c: cache_t; a: addr_t): boolean;
begin
  return !Open(c, a) & link[c][a].req_count < ReqDepth & !Busy_Elsewhere(c, a);
end;

-- LINK SENDS
procedure Send_Req(c: cache_t; a: addr_t; op: req_e);
begin
  assert link[c][a].req_count < ReqDepth "more REQ flits for one line than the cache can have";
  if !EvictFirst & op != ReqEvict & link[c][a].req_count = 1 & link[c][a].req[0] = ReqEvict then
    link[c][a].req[1] := ReqEvict;
    link[c][a].req[0] := op;
  else
    link[c][a].req[link[c][a].req_count] := op;
  end;
  link[c][a].req_count := link[c][a].req_count + 1;
end;

procedure Pop_Req(c: cache_t; a: addr_t);
begin
  if link[c][a].req_count = 2 then
    link[c][a].req[0] := link[c][a].req[1];
  end;
  link[c][a].req_count := link[c][a].req_count - 1;
  undefine link[c][a].req[link[c][a].req_count];
end;

procedure Send_Snp(c: cache_t; a: addr_t; op: snp_e);
begin
  assert link[c][a].snp = SnpNone "second snoop for one line at one cache";
  link[c][a].snp := op;
  home[a].snp_wait[c] := true;
end;

procedure Send_Rsp_Out(c: cache_t; a: addr_t; op: rsp_out_e; s: state_e; d: boolean);
begin
  assert link[c][a].rsp_out = RspOutNone "second RSP flit for one line in flight";
  link[c][a].rsp_out := op;
  if op = RspSnpResp then
    link[c][a].rsp_state := s;
    link[c][a].rsp_data := d;
  end;
end;

procedure Send_Rsp_In(c: cache_t; a: addr_t; op: rsp_in_e);
begin
  assert link[c][a].rsp_in = RspInNone "second Comp, WbGo or WbStale for one line in flight";
  link[c][a].rsp_in := op;
end;

procedure Send_Dat_Out(c: cache_t; a: addr_t; op: dat_out_e; d: boolean);
begin
  assert link[c][a].dat_out = DatOutNone "second data flit for one line in flight";
  link[c][a].dat_out := op;
  link[c][a].dat_out_fresh := d;
end;

procedure Send_Dat_In(c: cache_t; a: addr_t; g: state_e; e: boolean; d: boolean);
begin
  assert !link[c][a].dat_in "second CompData for one line in flight";
  link[c][a].dat_in := true;
  link[c][a].dat_grant := g;
  link[c][a].dat_error := e;
  if !e then
    link[c][a].dat_fresh := d;
  end;
end;

-- SNOOP TABLE
function Snoop_Next(op: snp_e; s: state_e): state_e;
begin
  switch op
  case SnpShared:
    switch s
    case StM, StO: return StO;
    case StE, StS: return StS;
    else return StI;
    endswitch;
  else
    return StI;
  endswitch;
end;

function Snoop_Data(op: snp_e; s: state_e): boolean;
begin
  return op != SnpInvalid & Dirty(s);
end;

-- the snoop's answer carries data taken from a way or a fill buffer entry
function Snoop_Owes(c: cache_t; a: addr_t): boolean;
begin
  if SnoopFill & line[c][a].fill_valid then
    return Snoop_Data(link[c][a].snp, line[c][a].fill_state);
  end;
  if line[c][a].victim = VicWriteBack & !line[c][a].victim_stale then
    return false;
  end;
  return Snoop_Data(link[c][a].snp, line[c][a].state);
end;

procedure Take_Snoop(c: cache_t; a: addr_t; owe: boolean);
var
  op:    snp_e;
  s:     state_e;
  d:     boolean;
  value: boolean;
begin
  op := link[c][a].snp;
  assert !line[c][a].owing "snoop while data owed to an earlier one";

  if SnoopFill & line[c][a].fill_valid then
    -- fill buffer entry answers for the granted state
    s := line[c][a].fill_state;
    d := Snoop_Data(op, s);
    value := line[c][a].fill_fresh;
    line[c][a].fill_state := Snoop_Next(op, s);
    if !Valid(line[c][a].fill_state) & !(d & owe) then
      undefine line[c][a].fill_fresh;
    end;
  elsif line[c][a].victim = VicWriteBack & !line[c][a].victim_stale then
    -- dirty victim answers I, with data unless SnpInvalid
    assert line[c][a].state = StI "victim still in its way";
    d := op != SnpInvalid;
    value := line[c][a].victim_fresh;
    line[c][a].victim_stale := true;
    undefine line[c][a].victim_fresh;
  else
    s := line[c][a].state;
    d := Snoop_Data(op, s);
    if Valid(s) then
      value := line[c][a].fresh;
    end;
    line[c][a].state := Snoop_Next(op, s);
    if !Valid(line[c][a].state) then
      if line[c][a].mshr = MshrUpgrade & ConvertUpgrade then
        line[c][a].mshr := MshrConverted;
      end;
      if line[c][a].victim = VicWriteClean & StaleCleanPin then
        line[c][a].victim_stale := true;
      end;
      if !(d & owe) then
        undefine line[c][a].fresh;
      end;
    end;
  end;

  if d & owe then
    line[c][a].owing := true;
  elsif d then
    Send_Dat_Out(c, a, DatSnpData, value);
  end;

  if SnoopFill then
    Send_Rsp_Out(c, a, RspSnpResp, Cached(c, a), d);
  else
    Send_Rsp_Out(c, a, RspSnpResp, line[c][a].state, d);
  end;

  if resv[c].valid & resv[c].addr = a then
    resv[c].valid := false;
    undefine resv[c].addr;
  end;

  link[c][a].snp := SnpNone;
end;

-- HOME
function Other_Holder(a: addr_t; c: cache_t): boolean;
begin
  return exists o: cache_t do o != c & home[a].dir[o] != DirNone end;
end;

function Home_Waits(a: addr_t): boolean;
begin
  return exists o: cache_t do home[a].snp_wait[o] | home[a].data_wait[o] end;
end;

procedure Home_Open(c: cache_t; a: addr_t; op: req_e);
begin
  home[a].busy := HomeSnoop;
  home[a].requester := c;
  home[a].op := op;
  home[a].comp := false;
end;

procedure Home_Grant(a: addr_t; err: boolean);
var
  r: cache_t;
  g: state_e;
  d: boolean;
begin
  r := home[a].requester;

  if home[a].comp then
    assert !Other_Holder(a, r) "Comp with another holder left";
    home[a].dir[r] := DirOwner;
    Send_Rsp_In(r, a, RspComp);
  elsif home[a].op = ReqReadShared then
    if home[a].buf_valid & !home[a].buf_passed then
      -- the owner kept O and supplied the line
      g := StS;
      d := home[a].buf_fresh;
    else
      if home[a].buf_valid & PassedToMemory then
        home[a].mem_fresh := home[a].buf_fresh;
      end;
      g := Other_Holder(a, r) ? StS : StE;
      d := home[a].mem_fresh;
    end;
    if err & !home[a].buf_valid then
      home[a].dir[r] := DirNone;
      Send_Dat_In(r, a, g, true, d);
    else
      home[a].dir[r] := (g = StE) ? DirOwner : DirShared;
      Send_Dat_In(r, a, g, false, d);
    end;
  else
    assert !Other_Holder(a, r) "unique grant with another holder left";
    if home[a].buf_valid then
      assert home[a].buf_passed "unique grant from an owner that kept the line";
      g := StM;
      d := home[a].buf_fresh;
    else
      g := StE;
      d := home[a].mem_fresh;
    end;
    if err & !home[a].buf_valid then
      home[a].dir[r] := DirNone;
      Send_Dat_In(r, a, g, true, d);
    else
      home[a].dir[r] := DirOwner;
      Send_Dat_In(r, a, g, false, d);
    end;
  end;

  home[a].busy := HomeWaitAck;
  undefine home[a].op;
  home[a].comp := false;
  home[a].buf_valid := false;
  home[a].buf_passed := false;
  undefine home[a].buf_fresh;
end;

procedure Home_Request(c: cache_t; a: addr_t; err: boolean);
var
  op: req_e;
begin
  op := link[c][a].req[0];
  Pop_Req(c, a);

  switch op
  case ReqEvict:
    -- no reply; a non-holder's Evict is ignored
    home[a].dir[c] := DirNone;

  case ReqReadShared:
    assert home[a].dir[c] = DirNone "read from a recorded holder";
    Home_Open(c, a, op);
    for o: cache_t do
      if o != c & home[a].dir[o] = DirOwner then
        Send_Snp(o, a, SnpShared);
      end;
    end;

  case ReqReadUnique, ReqUpgrade:
    assert op = ReqUpgrade | home[a].dir[c] = DirNone "read from a recorded holder";
    Home_Open(c, a, op);
    home[a].comp := home[a].dir[c] != DirNone;
    for o: cache_t do
      if o != c & home[a].dir[o] != DirNone then
        if home[a].dir[o] = DirOwner & !home[a].comp then
          Send_Snp(o, a, SnpUnique);
        else
          Send_Snp(o, a, SnpInvalid);
        end;
      end;
    end;

  case ReqWriteBack, ReqWriteClean:
    assert home[a].dir[c] != DirShared "writeback from a recorded sharer";
    if home[a].dir[c] = DirOwner then
      home[a].busy := HomeWaitData;
      home[a].requester := c;
      home[a].op := op;
      Send_Rsp_In(c, a, RspWbGo);
    else
      Send_Rsp_In(c, a, RspWbStale);
    end;
  else
    error "unknown request";
  endswitch;

  if home[a].busy = HomeSnoop & !Home_Waits(a) then
    Home_Grant(a, err);
  end;
end;

procedure Home_Close(a: addr_t);
begin
  home[a].busy := HomeIdle;
  undefine home[a].requester;
  undefine home[a].op;
end;

-- START
startstate "reset"
begin
  for a: addr_t do
    home[a].mem_fresh := true;
    home[a].busy := HomeIdle;
    undefine home[a].requester;
    undefine home[a].op;
    home[a].comp := false;
    home[a].buf_valid := false;
    undefine home[a].buf_fresh;
    home[a].buf_passed := false;
    for c: cache_t do
      home[a].dir[c] := DirNone;
      home[a].snp_wait[c] := false;
      home[a].data_wait[c] := false;
    end;
  end;

  for c: cache_t do
    resv[c].valid := false;
    undefine resv[c].addr;
    resv[c].hold := false;
    resv[c].sc_waiting := false;
    for a: addr_t do
      line[c][a].state := StI;
      undefine line[c][a].fresh;
      line[c][a].owing := false;
      line[c][a].comp_late := false;
      line[c][a].mshr := MshrNone;
      line[c][a].fill_valid := false;
      undefine line[c][a].fill_state;
      undefine line[c][a].fill_fresh;
      line[c][a].victim := VicNone;
      line[c][a].victim_stale := false;
      undefine line[c][a].victim_fresh;

      for i: req_slot_t do
        undefine link[c][a].req[i];
      end;
      link[c][a].req_count := 0;
      link[c][a].snp := SnpNone;
      link[c][a].rsp_out := RspOutNone;
      undefine link[c][a].rsp_state;
      undefine link[c][a].rsp_data;
      link[c][a].rsp_in := RspInNone;
      link[c][a].dat_out := DatOutNone;
      undefine link[c][a].dat_out_fresh;
      link[c][a].dat_in := false;
      undefine link[c][a].dat_grant;
      undefine link[c][a].dat_error;
      undefine link[c][a].dat_fresh;
    end;
  end;
end;

-- CACHE: CORE SIDE
ruleset c: cache_t; a: addr_t do

  rule "load miss"
    line[c][a].state = StI & May_Open(c, a)
  ==>
  begin
    line[c][a].mshr := MshrRead;
    Send_Req(c, a, ReqReadShared);
  end;

  rule "store miss"
    line[c][a].state = StI & May_Open(c, a)
  ==>
  begin
    line[c][a].mshr := MshrReadUnique;
    Send_Req(c, a, ReqReadUnique);
  end;

  -- an open WriteClean holds the upgrade back until WbGo or WbStale
  rule "store upgrade"
    (line[c][a].state = StS | line[c][a].state = StO) & May_Open(c, a)
  ==>
  begin
    line[c][a].mshr := MshrUpgrade;
    Send_Req(c, a, ReqUpgrade);
  end;

  -- a store takes its lock only while no snoop waits
  rule "store hit"
    Unique(line[c][a].state) & !Hold_On(c, a) & !Snoop_Waits(c)
  ==>
  begin
    Store_Write(c, a);
  end;

  -- replacement, CBO flush or CBO inval of a clean line; an open upgrade pins it
  rule "evict clean"
    (line[c][a].state = StS | line[c][a].state = StE) &
    (line[c][a].mshr = MshrNone | (!UpgradePin & line[c][a].mshr = MshrUpgrade)) &
    line[c][a].victim = VicNone & !Hold_On(c, a) & link[c][a].req_count < ReqDepth &
    !Busy_Elsewhere(c, a)
  ==>
  begin
    line[c][a].state := StI;
    undefine line[c][a].fresh;
    if resv[c].valid & resv[c].addr = a then
      resv[c].valid := false;
      undefine resv[c].addr;
    end;
    Send_Req(c, a, ReqEvict);
  end;

  -- replacement and CBO flush or inval of a dirty line
  rule "evict dirty"
    Dirty(line[c][a].state) & !line[c][a].owing & !Hold_On(c, a) & May_Open(c, a)
  ==>
  begin
    line[c][a].victim := VicWriteBack;
    line[c][a].victim_stale := false;
    line[c][a].victim_fresh := line[c][a].fresh;
    line[c][a].state := StI;
    undefine line[c][a].fresh;
    if resv[c].valid & resv[c].addr = a then
      resv[c].valid := false;
      undefine resv[c].addr;
    end;
    Send_Req(c, a, ReqWriteBack);
  end;

  rule "cbo clean"
    Dirty(line[c][a].state) & !line[c][a].owing & !Hold_On(c, a) & May_Open(c, a)
  ==>
  begin
    line[c][a].victim := VicWriteClean;
    line[c][a].victim_stale := false;
    if resv[c].valid & resv[c].addr = a then
      resv[c].valid := false;
      undefine resv[c].addr;
    end;
    Send_Req(c, a, ReqWriteClean);
  end;

  rule "install"
    line[c][a].fill_valid & !line[c][a].owing
  ==>
  begin
    assert line[c][a].state = StI "install over a valid way";
    if Valid(line[c][a].fill_state) then
      line[c][a].state := line[c][a].fill_state;
      line[c][a].fresh := line[c][a].fill_fresh;
    end;
    line[c][a].fill_valid := false;
    undefine line[c][a].fill_state;
    undefine line[c][a].fill_fresh;
  end;

  rule "owed data out"
    line[c][a].owing & link[c][a].dat_out = DatOutNone
  ==>
  begin
    line[c][a].owing := false;
    if line[c][a].fill_valid then
      Send_Dat_Out(c, a, DatSnpData, line[c][a].fill_fresh);
      if !Valid(line[c][a].fill_state) then
        undefine line[c][a].fill_fresh;
      end;
    else
      Send_Dat_Out(c, a, DatSnpData, line[c][a].fresh);
      if !Valid(line[c][a].state) then
        undefine line[c][a].fresh;
      end;
    end;
  end;

  -- LR takes a reservation and opens the hold window
  rule "lr"
    Unique(line[c][a].state) & !resv[c].hold & !Snoop_Waits(c)
  ==>
  begin
    resv[c].valid := true;
    resv[c].addr := a;
    resv[c].hold := true;
  end;

end;

-- LR/SC
ruleset c: cache_t do

  -- An SC after the window closed is left out, since it only fails or
  -- succeeds locally. An SC that may pass a waiting snoop is issued and
  -- performed in one step, because nothing else can touch the held line in
  -- between.
  rule "sc issue"
    resv[c].hold & !resv[c].sc_waiting & !ScPastSnoop
  ==>
  begin
    resv[c].sc_waiting := true;
  end;

  -- an SC with its reservation writes even while a snoop waits
  rule "sc"
    resv[c].hold & (ScPastSnoop | (resv[c].sc_waiting & !Snoop_Waits(c)))
  ==>
  begin
    if resv[c].valid then
      assert Unique(line[c][resv[c].addr].state) "reservation on a line not held unique";
      Store_Write(c, resv[c].addr);
    end;
    resv[c].valid := false;
    undefine resv[c].addr;
    resv[c].hold := false;
    resv[c].sc_waiting := false;
  end;

  -- The window is long enough for an SC already issued. Once it has closed
  -- no SC is issued, so the reservation is no longer read.
  rule "hold window expires"
    resv[c].hold & !resv[c].sc_waiting
  ==>
  begin
    resv[c].hold := false;
    resv[c].valid := false;
    undefine resv[c].addr;
  end;

end;

-- CACHE: FABRIC SIDE
ruleset c: cache_t; a: addr_t do

  rule "snoop"
    link[c][a].snp != SnpNone & !Hold_On(c, a)
  ==>
  begin
    Take_Snoop(c, a, false);
  end;

  -- no snoop data buffer free: answer now, send the data later
  rule "snoop, data owed"
    link[c][a].snp != SnpNone & !Hold_On(c, a) & Snoop_Owes(c, a)
  ==>
  begin
    Take_Snoop(c, a, true);
  end;

  rule "CompData"
    link[c][a].dat_in
  ==>
  var
    g: state_e;
  begin
    g := link[c][a].dat_grant;
    switch line[c][a].mshr
    case MshrRead:
      assert g = StS | g = StE "ReadShared granted M";
    case MshrReadUnique, MshrConverted:
      assert Unique(g) "unique read granted S";
    else
      error "CompData without a read";
    endswitch;
    assert line[c][a].state = StI & !line[c][a].fill_valid & !line[c][a].owing "CompData for a held line";

    if !link[c][a].dat_error then
      line[c][a].fill_valid := true;
      line[c][a].fill_state := g;
      line[c][a].fill_fresh := link[c][a].dat_fresh;
    end;
    line[c][a].mshr := MshrNone;
    Send_Rsp_Out(c, a, RspCompAck, StI, false);

    link[c][a].dat_in := false;
    undefine link[c][a].dat_grant;
    undefine link[c][a].dat_error;
    undefine link[c][a].dat_fresh;
  end;

  -- the state pipe writes M, then CompAck leaves
  rule "Comp"
    link[c][a].rsp_in = RspComp
  ==>
  begin
    assert line[c][a].mshr = MshrUpgrade "Comp without an upgrade";
    assert line[c][a].state = StS | line[c][a].state = StO "Comp for a line not held";
    assert !line[c][a].owing "Comp while data owed";
    if AckAfterWrite then
      line[c][a].state := StM;
      line[c][a].mshr := MshrNone;
    else
      line[c][a].comp_late := true;
    end;
    Send_Rsp_Out(c, a, RspCompAck, StI, false);
    link[c][a].rsp_in := RspInNone;
  end;

  rule "M written after CompAck"
    line[c][a].comp_late
  ==>
  begin
    if Valid(line[c][a].state) then
      line[c][a].state := StM;
    end;
    line[c][a].mshr := MshrNone;
    line[c][a].comp_late := false;
  end;

  rule "WbGo"
    link[c][a].rsp_in = RspWbGo
  ==>
  begin
    assert line[c][a].victim != VicNone "WbGo without a victim";
    assert !line[c][a].victim_stale "WbGo for a stale victim";
    if line[c][a].victim = VicWriteBack then
      Send_Dat_Out(c, a, DatWbData, line[c][a].victim_fresh);
    else
      assert Dirty(line[c][a].state) "WriteClean line not dirty at WbGo";
      Send_Dat_Out(c, a, DatWbData, line[c][a].fresh);
      line[c][a].state := (line[c][a].state = StM) ? StE : StS;
    end;
    line[c][a].victim := VicNone;
    line[c][a].victim_stale := false;
    undefine line[c][a].victim_fresh;
    link[c][a].rsp_in := RspInNone;
  end;

  rule "WbStale"
    link[c][a].rsp_in = RspWbStale
  ==>
  begin
    assert line[c][a].victim != VicNone "WbStale without a victim";
    assert line[c][a].victim_stale "WbStale for a live victim";
    line[c][a].victim := VicNone;
    line[c][a].victim_stale := false;
    undefine line[c][a].victim_fresh;
    link[c][a].rsp_in := RspInNone;
  end;

end;

-- HOME RULES
ruleset c: cache_t; a: addr_t; err: boolean do

  -- requests of one cache for one line in arrival order, each waiting while the line is busy;
  -- a read that needs no snoop is granted at once, and memory may answer it with an error
  rule "home takes request"
    link[c][a].req_count > 0 &
    (home[a].busy = HomeIdle | (!EvictWaitsBusy & link[c][a].req[0] = ReqEvict))
  ==>
  begin
    Home_Request(c, a, err);
  end;

end;

ruleset c: cache_t; a: addr_t do

  rule "home takes SnpResp"
    link[c][a].rsp_out = RspSnpResp
  ==>
  begin
    assert home[a].busy = HomeSnoop & home[a].snp_wait[c] "unexpected SnpResp";
    home[a].snp_wait[c] := false;
    switch link[c][a].rsp_state
    case StI: home[a].dir[c] := DirNone;
    case StS: home[a].dir[c] := DirShared;
    case StO: home[a].dir[c] := DirOwner;
    else error "SnpResp final state not I, S or O";
    endswitch;
    if link[c][a].rsp_data then
      home[a].data_wait[c] := true;
      home[a].buf_passed := link[c][a].rsp_state = StI;
    end;
    link[c][a].rsp_out := RspOutNone;
    undefine link[c][a].rsp_state;
    undefine link[c][a].rsp_data;
    if !Home_Waits(a) then
      Home_Grant(a, false);
    end;
  end;

  -- SnpData overtaking its SnpResp is held until the response is in
  rule "home takes SnpData"
    link[c][a].dat_out = DatSnpData & !home[a].snp_wait[c]
  ==>
  begin
    assert home[a].data_wait[c] "unexpected SnpData";
    assert !home[a].buf_valid "two owners sent data";
    home[a].data_wait[c] := false;
    home[a].buf_valid := true;
    home[a].buf_fresh := link[c][a].dat_out_fresh;
    link[c][a].dat_out := DatOutNone;
    undefine link[c][a].dat_out_fresh;
    if !Home_Waits(a) then
      Home_Grant(a, false);
    end;
  end;

  rule "home takes WbData"
    link[c][a].dat_out = DatWbData
  ==>
  begin
    assert home[a].busy = HomeWaitData & home[a].requester = c "unexpected WbData";
    home[a].mem_fresh := link[c][a].dat_out_fresh;
    if home[a].op = ReqWriteBack then
      home[a].dir[c] := DirNone;
    end;
    Home_Close(a);
    link[c][a].dat_out := DatOutNone;
    undefine link[c][a].dat_out_fresh;
  end;

  rule "home takes CompAck"
    link[c][a].rsp_out = RspCompAck
  ==>
  begin
    assert home[a].busy = HomeWaitAck & home[a].requester = c "unexpected CompAck";
    Home_Close(a);
    link[c][a].rsp_out := RspOutNone;
  end;

end;

-- INVARIANTS
function Line_Coherent(a: addr_t): boolean;
var
  unique_count: 0..NumCaches;
  dirty_count:  0..NumCaches;
  valid_count:  0..NumCaches;
begin
  unique_count := 0;
  dirty_count := 0;
  valid_count := 0;
  for c: cache_t do
    if Valid(Cached(c, a)) then
      valid_count := valid_count + 1;
    end;
    if Unique(Cached(c, a)) then
      unique_count := unique_count + 1;
    end;
    if Dirty(Cached(c, a)) then
      dirty_count := dirty_count + 1;
    end;
  end;
  return dirty_count <= 1 & (unique_count = 0 | valid_count = 1);
end;

-- every copy that can be read or passed on holds the latest write
function Line_Fresh(a: addr_t): boolean;
begin
  if home[a].buf_valid & !home[a].buf_fresh then
    return false;
  end;
  for c: cache_t do
    alias l: line[c][a]; k: link[c][a] do
      if (Valid(l.state) | (l.owing & !l.fill_valid)) & !l.fresh then
        return false;
      end;
      if l.fill_valid & (Valid(l.fill_state) | l.owing) & !l.fill_fresh then
        return false;
      end;
      if l.victim = VicWriteBack & !l.victim_stale & !l.victim_fresh then
        return false;
      end;
      if k.dat_in & !k.dat_error & !k.dat_fresh then
        return false;
      end;
      -- WbData of a WriteClean may be older: the line can be written again once WbGo has read it
      if (k.dat_out = DatSnpData | (k.dat_out = DatWbData & home[a].op = ReqWriteBack)) & !k.dat_out_fresh then
        return false;
      end;
    end;
  end;
  return true;
end;

-- memory is stale only while some place is responsible for the latest write
function Dirty_Kept(a: addr_t): boolean;
begin
  if home[a].mem_fresh | home[a].buf_valid | (home[a].comp & home[a].busy = HomeSnoop) then
    return true;
  end;
  for c: cache_t do
    alias l: line[c][a]; k: link[c][a] do
      if Dirty(Cached(c, a)) | l.owing | (l.comp_late & Valid(l.state)) |
         (l.victim = VicWriteBack & !l.victim_stale) |
         k.dat_out != DatOutNone | (k.dat_in & !k.dat_error & k.dat_grant = StM) |
         k.rsp_in = RspComp then
        return true;
      end;
    end;
  end;
  return false;
end;

invariant "single writer or many readers"
  forall a: addr_t do Line_Coherent(a) end;

invariant "every valid copy is the latest"
  forall a: addr_t do Line_Fresh(a) end;

invariant "no lost dirty data"
  forall a: addr_t do Dirty_Kept(a) end;

invariant "directory covers every holder"
  forall a: addr_t do
    forall c: cache_t do
      (Valid(Cached(c, a)) -> home[a].dir[c] != DirNone) &
      (line[c][a].fill_valid -> line[c][a].state = StI)
    end
  end;

-- PROGRESS
liveness "quiescence reachable"
  forall a: addr_t do
    home[a].busy = HomeIdle &
    forall c: cache_t do
      link[c][a].req_count = 0 & link[c][a].snp = SnpNone & link[c][a].rsp_out = RspOutNone &
      link[c][a].rsp_in = RspInNone & link[c][a].dat_out = DatOutNone & !link[c][a].dat_in &
      line[c][a].mshr = MshrNone & !line[c][a].fill_valid & line[c][a].victim = VicNone &
      !line[c][a].owing
    end
  end;

-- COVERAGE
cover "upgrade converted" exists c: cache_t do exists a: addr_t do line[c][a].mshr = MshrConverted end end;
cover "stale writeback" exists c: cache_t do exists a: addr_t do line[c][a].victim = VicWriteBack & line[c][a].victim_stale end end;
cover "stale writeclean" exists c: cache_t do exists a: addr_t do line[c][a].victim = VicWriteClean & line[c][a].victim_stale end end;
cover "owed data in O" exists c: cache_t do exists a: addr_t do line[c][a].owing & line[c][a].state = StO end end;
cover "owed data in I" exists c: cache_t do exists a: addr_t do line[c][a].owing & line[c][a].state = StI & !line[c][a].fill_valid end end;
cover "fill buffer snooped" exists c: cache_t do exists a: addr_t do line[c][a].fill_valid & line[c][a].fill_state = StI end end;
cover "Evict behind read" exists c: cache_t do exists a: addr_t do link[c][a].req_count = 2 end end;
cover "error CompData" exists c: cache_t do exists a: addr_t do link[c][a].dat_in & link[c][a].dat_error end end;
cover "snoop waits on hold" exists c: cache_t do Snoop_Waits(c) end;
cover "snoop waits while the other line is open"
  exists c: cache_t do exists a: addr_t do exists b: addr_t do
    a != b & link[c][a].snp != SnpNone & Hold_On(c, a) & Open(c, b)
  end end end;
cover "dirty grant" exists c: cache_t do exists a: addr_t do link[c][a].dat_in & link[c][a].dat_grant = StM end end;
