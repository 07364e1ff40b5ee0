# Slang elaborates every instance as its own module, so repeated units would be
# mapped once per instance. Identical bodies are merged here before synthesis.
set dedup_in $::env(OBJECTS_DIR)/dedup_in.rtlil
set dedup_out $::env(OBJECTS_DIR)/dedup_out.rtlil
set dedup_python python3
if { [info exists ::env(PYTHON_EXE)] && $::env(PYTHON_EXE) ne "" } {
  set dedup_python $::env(PYTHON_EXE)
}

write_rtlil $dedup_in
exec $dedup_python [file join [file dirname [info script]] dedup_modules.py] $dedup_in $dedup_out
design -reset
read_rtlil $dedup_out
hierarchy -check -top $::env(DESIGN_NAME)
file delete $dedup_in
