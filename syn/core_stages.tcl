# endpoint groups of one core by the stage whose logic ends in them
set core_stages {
  "IF1 fetch"             {u_frontend.u_fetch.* u_frontend.u_ptcm.*}
  "IF2 predecode"         {*.id_*}
  "ID decode"             {*.issue_*}
  "ID boundary"           {u_frontend.u_boundary.*}
  "RR register read"      {*.ex1_*}
  "EX1 execute"           {*.ex2_*}
  "EX2 accumulate, write" {*.ex3_* u_exec.u_regfile.* u_exec.u_accfile.* u_exec.u_predfile.*}
  "load-store unit"       {u_lsu.*}
  "duplicate choice"      {u_frontend.u_decode.u_dup_choice.*}
  "duplicate compare"     {u_dup_compare.report_*}
  "duplicate report"      {u_dup_report.*}
  "unit check registers"  {u_exec.*.mac_check_*}
}
