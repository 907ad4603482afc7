# Source files named by file lists of an RTL folder, with each path pointed into that folder.
proc rtl_files {rtl lists} {
  set files {}
  foreach list $lists {
    set handle [open $rtl/$list]
    foreach line [split [read $handle] "\n"] {
      set line [string trim $line]
      if {$line eq "" || [string index $line 0] eq "#"} continue
      set index [string last "rtl/" $line]
      lappend files $rtl/[string range $line [expr {$index + 4}] end]
    }
    close $handle
  }
  return $files
}
