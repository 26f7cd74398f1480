# =============================================================================
# M23_equiv.sby : erc_enc equivalence with mutant M23
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M23 -f mutate.awk table.tsv erc_enc.sv > erc_enc_m23.sv
read_slang -D SYNTHESIS --top M23_equiv erc_pkg.sv erc_enc_pkg.sv erc_evb_skid.sv erc_enc_pack.sv erc_enc.sv erc_enc_m23.sv M23_equiv.sv
prep -top M23_equiv
memory_map

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_enc_pkg.sv
../../rtl/erc_evb_skid.sv
../../rtl/erc_enc_pack.sv
../../rtl/erc_enc.sv
table.tsv
M23_equiv.sv

# Mutated copy of erc_enc, renamed so that both can be elaborated together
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
  if (file != "rtl/erc_enc.sv") {
    print "mutate: no row " id " for rtl/erc_enc.sv" > "/dev/stderr"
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
    if (text[i] == "module erc_enc") {
      text[i] = "module erc_enc_m23"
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
