# Run over the netlists twice: the first pass finds the modules, the second renames them

# Verilator reserves a double underscore, so runs of other characters become one
function plain(name) {
  sub(/^\\/, "", name)
  gsub(/[^A-Za-z0-9]+/, "_", name)
  sub(/_$/, "", name)
  return name
}

FNR == NR {
  if ($1 == "module") {
    name = $2
    sub(/\(.*/, "", name)
    if (substr(name, 1, 1) == "\\") {
      module[name] = plain(name)
      if (module[name] in taken) {
        print "plain_modules.awk: two modules become " module[name] > "/dev/stderr"
        exit 1
      }
      taken[module[name]] = 1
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

# Verilator's preprocessor refuses a line of more than 40,000 tokens, and a port of a few thousand
# bits is one line of the netlist. A long line is broken after each comma that follows a space,
# which ends an escaped name, so no name is split.
length($0) > 10000 {
  gsub(/ , /, " ,\n")
}

{
  print
}
