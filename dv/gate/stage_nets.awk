# Cells sit in modules <top>_part<n>, instantiated as u_part<n> in the top.
/^module / {
  scope = "u_dut."
  if (match($2, /_part[0-9]+/)) scope = "u_dut.u_" substr($2, RSTART + 1, RLENGTH - 1) "."
}

# STAGE FLAGS
/^  reg \\[^ ]*\.ram_(req|write|read)_q\$[^ ]*\.IQN ;$/ {
  flags[++flag_count] = scope $2 " "
}

# MACRO ENABLES
$1 ~ /^fakeram/ && $3 == "(" {
  enables[++enable_count] = scope $2 " .ce_in"
  enables[++enable_count] = scope $2 " .we_in"
}
$1 ~ /^fakeregfile/ && $3 == "(" {
  enables[++enable_count] = scope $2 " .wen_in"
  enables[++enable_count] = scope $2 " .ren_in"
}

END {
  if (flag_count == 0 || enable_count == 0) {
    print "no RAM stage flags or macros in the netlist" > "/dev/stderr"
    exit 1
  }
  printf "wire [%d:0] stage_flags = {\n", flag_count - 1
  for (i = 1; i <= flag_count; i++) printf "  %s%s\n", flags[i], (i < flag_count) ? "," : ""
  print "};"
  printf "wire [%d:0] macro_enables = {\n", enable_count - 1
  for (i = 1; i <= enable_count; i++) printf "  %s%s\n", enables[i], (i < enable_count) ? "," : ""
  print "};"
}
