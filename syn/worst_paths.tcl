# The ten worst setup endpoints at WC and hold endpoints at BC, each as one PATH line with its
# slack, logic levels, startpoint and endpoint, then the worst path of each check in full. A
# timing model counts as one level.
proc path_levels {path_end} {
  set levels 0
  foreach point [lrange [get_property $path_end points] 1 end] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && ![sta::Pin_is_top_level_port $pin]} {
      incr levels
    }
  }
  return $levels
}

foreach {check delay scene} {setup max WC hold min BC} {
  puts "WORST ${check}_$scene"
  set rank 0
  foreach path_end [lrange [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 10 \
                              -endpoint_path_count 1 -sort_by_slack] 0 9] {
    incr rank
    puts "PATH ${check}_$scene $rank [sta::format_time [$path_end slack] 1] levels [path_levels $path_end]\
          [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]"
  }
}
report_checks -path_delay max -scenes WC -fields {fanout cap slew} -digits 1
report_checks -path_delay min -scenes BC -digits 1
