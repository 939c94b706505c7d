# Run over the netlists twice: the first pass finds the modules, the second renames them

function plain(name) {
  sub(/^\\/, "", name)
  gsub(/[^A-Za-z0-9_]/, "_", name)
  return name
}

FNR == NR {
  if ($1 == "module") {
    name = $2
    sub(/\(.*/, "", name)
    if (substr(name, 1, 1) == "\\") {
      module[name] = plain(name)
    }
  }
  next
}

$1 == "module" && ($2 in module) {
  $0 = "module " module[$2] substr($0, 8 + length($2))
}

$1 in module {
  $0 = "  " module[$1] substr($0, 3 + length($1))
}

{
  print
}
