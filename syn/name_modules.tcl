# Yosys names a module built with parameters $paramod$<hash>\<name>, and
# keep_hierarchy -min_cost never keeps a module whose name starts with $, so
# every unit would be flattened into the top. Such a module is renamed to its
# source name, or to <name>_<n> in order of the old names when the source
# module is built several ways.
set modules [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"]
set variants [dict create]
foreach module [lsort $modules] {
  if {[regexp {^\$paramod(\$[0-9a-f]+)?\\([^\\]+)} $module -> hash base]} {
    dict lappend variants $base $module
  }
}

dict for {base paramods} $variants {
  set index 0
  foreach module $paramods {
    incr index
    set name $base
    if {[llength $paramods] > 1 || [lsearch -exact $modules $base] >= 0} {
      set name ${base}_$index
    }
    if {[lsearch -exact $modules $name] >= 0} {
      error "module $name already exists"
    }
    yosys chtype -map $module $name
    yosys rename $module $name
  }
}
