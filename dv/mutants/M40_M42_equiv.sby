# =============================================================================
# M40_M42_equiv.sby : erc_sort_flags equivalence with mutants M40 and M42
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M40 -f mutate.awk table.tsv erc_sort_flags.sv > erc_sort_flags_m40.sv
!awk -F '\t' -v id=M42 -f mutate.awk table.tsv erc_sort_flags.sv > erc_sort_flags_m42.sv
read_slang -D SYNTHESIS --top M40_M42_equiv erc_pkg.sv erc_sort_flags.sv erc_sort_flags_m40.sv erc_sort_flags_m42.sv M40_M42_equiv.sv
prep -top M40_M42_equiv

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_sort_flags.sv
table.tsv
M40_M42_equiv.sv

# Mutated copies of erc_sort_flags, renamed so that all can be elaborated
# together
[file mutate.awk]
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
  if (file != "rtl/erc_sort_flags.sv") {
    print "mutate: no row " id " for rtl/erc_sort_flags.sv" > "/dev/stderr"
    exit 1
  }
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
    if (text[i] == "module erc_sort_flags") {
      text[i] = "module erc_sort_flags_" tolower(id)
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
