#!/usr/bin/env bash
# Usage: filelist.sh FILELIST
# Prints the source files of a file list with nested -f lists expanded, paths as written.
set -eu

expand() {
  local line
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      "" | +incdir*) ;;
      "-f "*) expand "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}

expand "${1:?usage: filelist.sh FILELIST}"
