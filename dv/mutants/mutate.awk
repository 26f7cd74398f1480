# =============================================================================
# mutate.awk : copy of one RTL module with one mutant row applied
# =============================================================================
# Usage: awk -F '\t' -v id=M19 -v module=erc_entry -f mutate.awk table.tsv erc_entry.sv
# The copy, module or package, is renamed <module>_<id> so that it elaborates
# beside the original.
FNR == NR {
  if ($1 == id) {
    file = $2
    line = $3
    old  = $4
    new  = $5
  }
  next
}

{
  text[FNR] = $0
  count     = FNR
}

END {
  if (file != "rtl/" module ".sv") {
    print "mutate: no row " id " for rtl/" module ".sv" > "/dev/stderr"
    exit 1
  }

  # Moved line found again by its exact text
  if (text[line] != old) {
    hits = 0
    for (i = 1; i <= count; i++) {
      if (text[i] == old) {
        hits++
        at = i
      }
    }
    if (hits != 1) {
      print "mutate: line of " id " not found once" > "/dev/stderr"
      exit 1
    }
    line = at
  }
  text[line] = new

  renamed = 0
  for (i = 1; i <= count; i++) {
    if (text[i] == "module " module) {
      text[i] = "module " module "_" tolower(id)
      renamed++
    } else if (text[i] == "package " module ";") {
      text[i] = "package " module "_" tolower(id) ";"
      renamed++
    }
  }
  if (renamed != 1) {
    print "mutate: module header not found once" > "/dev/stderr"
    exit 1
  }

  for (i = 1; i <= count; i++) {
    print text[i]
  }
}
