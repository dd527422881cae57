proc htd_report_check_setup {out} {
  sta::redirect_string_begin
  set clean [check_setup -verbose -unconstrained_endpoints -no_clock -multiple_clock -loops \
    -generated_clocks]
  set problems [sta::redirect_string_end]
  puts $out "check_setup begin"
  puts -nonewline $out $problems
  puts $out "check_setup end [expr {$clean ? "clean" : "failed"}]"
}
