# Prints the C++ files that Verilator wrote of which more than 80% of the
# lines are initial-block coroutines, which is where the test bodies go.

function flush() {
  if (total > 0 && body > 0.8 * total) print name
}

FNR == 1 {
  flush()
  name = FILENAME
  body = 0
  total = 0
  inside = 0
}

/^[A-Za-z].*[)] [{]$/ {
  inside = ($0 ~ /_eval_initial__TOP__Vtiming/)
}

{
  total++
  if (inside) body++
}

END {
  flush()
}
