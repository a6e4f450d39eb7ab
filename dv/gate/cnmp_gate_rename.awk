# Every module defined in the netlist gets the suffix _gate, in its definition and in each
# instance. The file is read twice, first for the module names.
FNR == NR {
  if ($1 == "module") {
    name = $2
    sub(/\(.*/, "", name)
    defined[name] = 1
  }
  next
}

$1 == "module" || ($1 in defined) {
  name = $1 == "module" ? $2 : $1
  sub(/\(.*/, "", name)
  if (name in defined) {
    at = index($0, name)
    # An escaped name ends at its space, so the suffix goes in front of that space.
    $0 = substr($0, 1, at + length(name) - 1) "_gate" substr($0, at + length(name))
  }
}

{ print }
