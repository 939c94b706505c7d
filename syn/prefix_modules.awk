# Run over the netlist twice: the first pass finds the modules, the second renames them

function renamed(name) {
  if (substr(name, 1, 1) == "\\") {
    return "\\" prefix substr(name, 2)
  }
  return prefix name
}

FNR == NR {
  if ($1 == "module") {
    name = $2
    sub(/\(.*/, "", name)
    if (name != top) {
      module[name] = 1
    }
  }
  next
}

$1 == "module" {
  name = $2
  sub(/\(.*/, "", name)
  if (name in module) {
    $0 = "module " renamed(name) substr($0, 8 + length(name))
  }
}

$1 in module {
  $0 = "  " renamed($1) substr($0, 3 + length($1))
}

{
  print
}
