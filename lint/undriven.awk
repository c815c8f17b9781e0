# =============================================================================
# undriven.awk : variables that read_slang ties to x
# =============================================================================
# read_slang drives every bit of a variable that the RTL never assigns from a
# $buf cell with a constant x input, which check does not report.
/^ *cell \$buf / { in_buf = 1; tied = 0 }
in_buf && /^ *connect \\A / && /[0-9]+'[01]*x/ { tied = 1 }
in_buf && /^ *connect \\Y / && tied { print "undriven: " $3 " " $4; found++ }
/^ *end$/ { in_buf = 0 }
END {
  if (found) {
    print "elab: " found " undriven variable bits"
    exit 1
  }
}
