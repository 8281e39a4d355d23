-- HARQ process life cycle as messages between two jobs, the host and the
-- process table of one process; order of arrival at the table is free

const
  NJOBS: 2;
  NTB: 3;

type
  job_t: 0..NJOBS-1;
  tb_t: 0..NTB-1;
  mode_t: enum { M_NONE, M_NEW, M_RETX, M_DIS };
  phase_t: enum { J_IDLE, J_ACQ, J_RUN, J_WB, J_REL, J_DONE };
  msg_t: enum { NO_MSG, ACQ, REL, FETCH_ERR, WB_ERR };
  cmd_t: enum { NO_CMD, FLUSH, DISABLE, ENABLE };
  result_t: enum { R_NONE, R_GRANT, R_BUSY, R_ILLEGAL };

var
  -- process table entry
  e_valid: boolean;
  e_owned: boolean;
  e_owner: job_t;
  e_ndi: boolean;
  e_geo: boolean;
  e_disabled: boolean;
  e_inv: boolean;
  e_wb_err: boolean;

  -- host view of the process: the last granted job's block
  host_ndi: boolean;
  host_geo: boolean;
  host_cmd: cmd_t;

  -- transport block whose soft data the stored buffer holds, and whether
  -- that data may still be combined (not flushed, not damaged)
  host_tb: tb_t;
  stored_tb: tb_t;
  stored_ok: boolean;

  -- jobs
  phase: array [job_t] of phase_t;
  msg: array [job_t] of msg_t;
  j_ndi: array [job_t] of boolean;
  j_geo: array [job_t] of boolean;
  j_mode: array [job_t] of mode_t;
  j_killed: array [job_t] of boolean;
  j_result: array [job_t] of result_t;
  j_tb: array [job_t] of tb_t;

-- host posts a job: a retransmission of the current block or a new block;
-- acquires reach the table in ring order, one at a time
ruleset j: job_t; fresh: boolean do
  rule "post job"
    phase[j] = J_IDLE & msg[j] = NO_MSG
    & forall k: job_t do msg[k] != ACQ endforall
  ==>
  begin
    -- a new block toggles ndi against the last granted job of the process
    if fresh then
      j_ndi[j] := !host_ndi;
      j_tb[j] := (host_tb + 1) % NTB;
      j_geo[j] := !host_geo;
    else
      j_ndi[j] := host_ndi;
      j_tb[j] := host_tb;
      j_geo[j] := host_geo;
    endif;
    j_killed[j] := false;
    j_mode[j] := M_NONE;
    j_result[j] := R_NONE;
    msg[j] := ACQ;
    phase[j] := J_ACQ;
  endrule;
endruleset;

-- host commands
ruleset c: cmd_t do
  rule "host command"
    host_cmd = NO_CMD & c != NO_CMD
  ==>
  begin
    host_cmd := c;
  endrule;
endruleset;

-- table takes a host command
rule "table command"
  host_cmd != NO_CMD
==>
begin
  -- the command orders against job accesses where it reaches the table
  if host_cmd = FLUSH | host_cmd = DISABLE then
    stored_ok := false;
  endif;
  switch host_cmd
  case FLUSH:
    if e_owned then e_inv := true; else e_valid := false; endif;
  case DISABLE:
    e_disabled := true;
    if e_owned then e_inv := true; else e_valid := false; endif;
  case ENABLE:
    e_disabled := false;
  endswitch;
  host_cmd := NO_CMD;
endrule;

-- table takes a job message
ruleset j: job_t do
  rule "table message"
    msg[j] != NO_MSG
  ==>
  begin
    switch msg[j]
    case ACQ:
      assert phase[j] = J_ACQ "acquire from a job not acquiring";
      if e_owned then
        j_result[j] := R_BUSY;
      elsif e_disabled then
        e_owned := true; e_owner := j; e_inv := false; e_wb_err := false;
        j_result[j] := R_GRANT; j_mode[j] := M_DIS;
        host_ndi := j_ndi[j]; host_tb := j_tb[j]; host_geo := j_geo[j];
      elsif e_valid & e_ndi = j_ndi[j] & e_geo != j_geo[j] then
        j_result[j] := R_ILLEGAL;
      else
        e_owned := true; e_owner := j; e_inv := false; e_wb_err := false;
        j_result[j] := R_GRANT;
        host_ndi := j_ndi[j]; host_tb := j_tb[j]; host_geo := j_geo[j];
        if e_valid & e_ndi = j_ndi[j] then
          j_mode[j] := M_RETX;
          -- combining reads the stored buffer
          assert stored_ok & stored_tb = j_tb[j]
            "retransmission combines data of another or a flushed block";
        else
          j_mode[j] := M_NEW;
        endif;
      endif;
    case FETCH_ERR:
      assert e_owned & e_owner = j & j_mode[j] = M_RETX "unexpected fetch error";
      j_mode[j] := M_NEW;
    case WB_ERR:
      assert e_owned & e_owner = j & (j_mode[j] = M_NEW | j_mode[j] = M_RETX)
        "unexpected write-back error";
      e_wb_err := true;
    case REL:
      assert e_owned & e_owner = j "release by a job that does not own the process";
      if j_mode[j] = M_DIS | j_killed[j] | e_inv | e_wb_err then
        e_valid := false;
      else
        e_valid := true;
      endif;
      e_ndi := j_ndi[j];
      e_geo := j_geo[j];
      e_owned := false;
      e_inv := false;
      e_wb_err := false;
    endswitch;
    msg[j] := NO_MSG;
  endrule;
endruleset;

-- job sees its acquire answer
ruleset j: job_t do
  rule "acquire answered"
    phase[j] = J_ACQ & msg[j] = NO_MSG
  ==>
  begin
    if j_result[j] = R_GRANT then
      phase[j] := J_RUN;
    else
      phase[j] := J_DONE;
    endif;
  endrule;

  rule "fetch error"
    phase[j] = J_RUN & msg[j] = NO_MSG & j_mode[j] = M_RETX
  ==>
  begin
    msg[j] := FETCH_ERR;
  endrule;

  rule "decode ends"
    phase[j] = J_RUN & msg[j] = NO_MSG
  ==>
  begin
    phase[j] := J_WB;
  endrule;

  rule "write-back error"
    phase[j] = J_WB & msg[j] = NO_MSG & (j_mode[j] = M_NEW | j_mode[j] = M_RETX)
  ==>
  begin
    msg[j] := WB_ERR;
  endrule;

  rule "write-back complete"
    phase[j] = J_WB & msg[j] = NO_MSG
  ==>
  begin
    -- buffer now holds this block, good only if nothing failed and the
    -- host has not moved on or flushed in the meantime
    if j_mode[j] = M_NEW | j_mode[j] = M_RETX then
      stored_tb := j_tb[j];
      stored_ok := !e_wb_err & !j_killed[j] & !e_inv;
    endif;
    msg[j] := REL;
    phase[j] := J_REL;
  endrule;

  rule "kill"
    (phase[j] = J_RUN | phase[j] = J_WB) & msg[j] = NO_MSG & !j_killed[j]
  ==>
  begin
    j_killed[j] := true;
  endrule;

  rule "released"
    phase[j] = J_REL & msg[j] = NO_MSG
  ==>
  begin
    phase[j] := J_DONE;
  endrule;

  rule "retire"
    phase[j] = J_DONE
  ==>
  begin
    phase[j] := J_IDLE;
    undefine j_ndi[j];
    undefine j_geo[j];
    undefine j_tb[j];
    j_mode[j] := M_NONE;
    j_killed[j] := false;
    j_result[j] := R_NONE;
  endrule;
endruleset;

startstate
begin
  e_valid := false; e_owned := false; e_owner := 0; e_ndi := false; e_geo := false;
  e_disabled := false; e_inv := false; e_wb_err := false;
  host_ndi := false; host_geo := false; host_cmd := NO_CMD;
  host_tb := 0; stored_tb := 0; stored_ok := false;
  for j: job_t do
    phase[j] := J_IDLE; msg[j] := NO_MSG; undefine j_ndi[j]; undefine j_geo[j]; undefine j_tb[j];
    j_mode[j] := M_NONE; j_killed[j] := false; j_result[j] := R_NONE;
  endfor;
endstartstate;

-- one owner, and it is a running job
invariant "single owner"
  forall a: job_t do forall b: job_t do
    (a != b) -> !((phase[a] = J_RUN | phase[a] = J_WB) & (phase[b] = J_RUN | phase[b] = J_WB))
  endforall endforall;

invariant "owner is running"
  e_owned -> ((phase[e_owner] = J_ACQ & j_result[e_owner] = R_GRANT) | phase[e_owner] = J_RUN
              | phase[e_owner] = J_WB | phase[e_owner] = J_REL);

invariant "disabled job writes nothing"
  forall j: job_t do (j_mode[j] = M_DIS & phase[j] = J_WB) -> msg[j] != WB_ERR endforall;
