# A register file's abstract with its M4 obstruction widened to the whole macro

/^  SIZE / {
  width = $2
}

/^  OBS/ {
  in_obstruction = 1
}

in_obstruction && /LAYER M4 ;/ {
  m4 = 1
  print
  next
}

m4 && /RECT / {
  if (!sub(/RECT [0-9.]+ 0 [0-9.]+ /, "RECT 0 0 " width " ")) {
    print "regfile_lef.awk: M4 obstruction not understood: " $0 > "/dev/stderr"
    exit 1
  }
  m4 = 0
  widened = 1
}

{
  print
}

END {
  if (!widened) {
    print "regfile_lef.awk: no M4 obstruction found" > "/dev/stderr"
    exit 1
  }
}
