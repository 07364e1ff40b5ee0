# Cell counts per module from the Yosys statistics, submodules included.
# Modules that slang made per instance (name$path) are folded under their name,
# and a module shared by several instances counts once per instance.

/^=== design hierarchy ===/ { module = ""; next }
/^=== .* ===$/ { module = $2; modules[module] = 1; in_submodules = 0; next }
module != "" && $NF == "cells" && !(module in local_cells) { local_cells[module] = $1; next }
module != "" && $NF == "submodules" { in_submodules = 1; next }
module != "" && in_submodules && NF == 3 { children[module] = children[module] " " $1 "*" $3; used[$3] = 1; next }
module != "" && in_submodules && NF != 3 { in_submodules = 0 }

function total(name,    list, count, i, pair) {
  if (name in totals) return totals[name]
  totals[name] = local_cells[name]
  count = split(children[name], list, " ")
  for (i = 1; i <= count; i++) {
    split(list[i], pair, "*")
    totals[name] += pair[1] * total(pair[2])
  }
  return totals[name]
}

function place(name, copies,    list, count, i, pair) {
  placed[name] += copies
  count = split(children[name], list, " ")
  for (i = 1; i <= count; i++) {
    split(list[i], pair, "*")
    place(pair[2], copies * pair[1])
  }
}

END {
  for (name in modules)
    if (!(name in used)) place(name, 1)
  for (name in modules) {
    base = name
    sub(/\$.*/, "", base)
    instances[base] += placed[name]
    cells[base] += placed[name] * total(name)
  }
  for (base in instances)
    printf "  %-28s %9d %11d %11d\n", base, instances[base], cells[base] / instances[base], cells[base]
}
