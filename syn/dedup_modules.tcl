# Slang elaborates every instance as its own module, so repeated units would be
# mapped once per instance. Identical bodies are merged here before synthesis.
# No hierarchy pass follows the reload, because it would drop the unused
# Liberty cells that the flow later needs to estimate module sizes.
set dedup_in $::env(OBJECTS_DIR)/dedup_in.rtlil
set dedup_out $::env(OBJECTS_DIR)/dedup_out.rtlil
set dedup_python python3
if { [info exists ::env(PYTHON_EXE)] && $::env(PYTHON_EXE) ne "" } {
  set dedup_python $::env(PYTHON_EXE)
}

write_rtlil $dedup_in
design -reset
exec $dedup_python [file join [file dirname [info script]] dedup_modules.py] $dedup_in $dedup_out
read_rtlil $dedup_out
file delete $dedup_in
