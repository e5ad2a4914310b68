# File lists of the synthesis scripts

# Read a file list without the checkers and their bindings, which only simulation runs
proc read_file_list {path} {
  set folder [file dirname $path]
  set files {}
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line]} {
      continue
    }
    if {[string match "-*" $line] || [string match "+*" $line]} {
      error "file list $path: option '$line' is not read by this script"
    }
    if {[string match "*_checker.sv" $line] || [string match "*_bind.sv" $line]} {
      continue
    }
    lappend files [file join $folder $line]
  }
  close $channel
  return $files
}
