-- process-table read-modify-write pipeline, cycle by cycle, on one
-- single-port RAM: an op reads in RD, modifies in MOD with the bypass from
-- WR, and writes in WR; a new op enters only when WR leaves the port free

const
  NJOBS: 2;
  NPROC: 2;

type
  job_t: 0..NJOBS-1;
  proc_t: 0..NPROC-1;
  op_t: enum { OP_NONE, OP_ACQ, OP_REL, OP_FLUSH };
  src_t: 0..NJOBS;
  entry_t: record
    valid: boolean;
    owned: boolean;
    owner: job_t;
  end;
  stage_t: record
    op: op_t;
    src: src_t;
    addr: proc_t;
    data: entry_t;
  end;
  jphase_t: enum { J_IDLE, J_ACQ_REQ, J_ACQ_WAIT, J_OWN, J_REL_REQ, J_REL_WAIT };

var
  ram: array [proc_t] of entry_t;
  golden: array [proc_t] of entry_t;
  rd: stage_t;
  md: stage_t;
  wr: stage_t;
  jphase: array [job_t] of jphase_t;
  jproc: array [job_t] of proc_t;
  flush_req: boolean;
  flush_addr: proc_t;

procedure clear_stage(var s: stage_t);
begin
  s.op := OP_NONE;
  undefine s.src;
  undefine s.addr;
  undefine s.data;
end;

function apply(e: entry_t; op: op_t; src: src_t): entry_t;
var n: entry_t;
begin
  n := e;
  switch op
  case OP_ACQ:
    if !e.owned then
      n.owned := true;
      n.owner := src;
    endif;
  case OP_REL:
    n.owned := false;
    undefine n.owner;
    n.valid := true;
  case OP_FLUSH:
    n.valid := false;
  endswitch;
  return n;
end;

-- one clock edge; choice names the requester that enters RD if the port is free
ruleset choice: 0..NJOBS+1 do
  rule "clock"
    true
  ==>
  var port_free: boolean;
      incoming: stage_t;
      seen: entry_t;
  begin
    port_free := (wr.op = OP_NONE);

    -- WR: write back
    if wr.op != OP_NONE then
      ram[wr.addr] := wr.data;
    endif;

    -- MOD: new value from the bypass or the read data, checked against the
    -- table applied in entry order
    if md.op != OP_NONE then
      if wr.op != OP_NONE & wr.addr = md.addr then
        seen := wr.data;
      else
        seen := md.data;
      endif;
      assert seen.valid = golden[md.addr].valid & seen.owned = golden[md.addr].owned
        & (seen.owned -> seen.owner = golden[md.addr].owner) "stale entry read";
      if md.op = OP_REL then
        assert seen.owned & seen.owner = md.src "release by a job that does not own the entry";
      endif;
      golden[md.addr] := apply(golden[md.addr], md.op, md.src);
      wr.op := md.op; wr.src := md.src; wr.addr := md.addr;
      wr.data := apply(seen, md.op, md.src);
      -- answers
      if md.op = OP_ACQ then
        if !seen.owned then jphase[md.src] := J_OWN; else jphase[md.src] := J_IDLE; endif;
      elsif md.op = OP_REL then
        jphase[md.src] := J_IDLE;
      endif;
    else
      clear_stage(wr);
    endif;

    -- RD: read data for the op entered last cycle
    if rd.op != OP_NONE then
      md := rd;
      md.data := ram[rd.addr];
    else
      clear_stage(md);
    endif;

    -- entry of a new op
    clear_stage(rd);
    if port_free then
      if choice < NJOBS then
        if jphase[choice] = J_ACQ_REQ then
          rd.op := OP_ACQ; rd.src := choice; rd.addr := jproc[choice];
          jphase[choice] := J_ACQ_WAIT;
        elsif jphase[choice] = J_REL_REQ then
          rd.op := OP_REL; rd.src := choice; rd.addr := jproc[choice];
          jphase[choice] := J_REL_WAIT;
        endif;
      elsif choice = NJOBS & flush_req then
        rd.op := OP_FLUSH; rd.src := NJOBS; rd.addr := flush_addr;
        flush_req := false;
      endif;
    endif;
  endrule;
endruleset;

-- requesters
ruleset j: job_t; p: proc_t do
  rule "job acquires"
    jphase[j] = J_IDLE
  ==>
  begin
    jproc[j] := p;
    jphase[j] := J_ACQ_REQ;
  endrule;
endruleset;

ruleset j: job_t do
  rule "job releases"
    jphase[j] = J_OWN
  ==>
  begin
    jphase[j] := J_REL_REQ;
  endrule;
endruleset;

ruleset p: proc_t do
  rule "host flush"
    !flush_req
  ==>
  begin
    flush_req := true;
    flush_addr := p;
  endrule;
endruleset;

startstate
begin
  for p: proc_t do
    ram[p].valid := false; ram[p].owned := false; undefine ram[p].owner;
    golden[p] := ram[p];
  endfor;
  clear_stage(rd); clear_stage(md); clear_stage(wr);
  for j: job_t do jphase[j] := J_IDLE; undefine jproc[j]; endfor;
  flush_req := false;
  undefine flush_addr;
endstartstate;

invariant "one owner per entry"
  forall a: job_t do forall b: job_t do
    (a != b & jphase[a] = J_OWN & jphase[b] = J_OWN) -> jproc[a] != jproc[b]
  endforall endforall;

invariant "owner recorded"
  forall j: job_t do
    jphase[j] = J_OWN -> (golden[jproc[j]].owned & golden[jproc[j]].owner = j)
  endforall;
