# Sourced by the synthesis and gate scripts, which run from the repository root

# Sources of a file list with its nested lists expanded, one path a line
list_files() {
  grep -v -e '^\s*$' -e '^\s*//' -e '^\s*#' "$1" | while read -r line; do
    case $line in
      -f\ *) list_files "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done
}
