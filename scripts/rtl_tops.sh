#!/usr/bin/env bash
# prints the fbp_* modules declared by the files of a file list
set -euo pipefail

list=${1:-rtl/fbp.f}
if [ ! -f "$list" ]; then
  echo "rtl_tops: $list is missing" >&2
  exit 1
fi

status=0
while read -r path _; do
  case $path in
    '' | '#'* | '//'* | [-+]*) continue ;;
  esac
  if [ ! -f "$path" ]; then
    echo "rtl_tops: $list names $path, which is missing" >&2
    status=1
    continue
  fi
  stem=$(basename "$path")
  stem=${stem%.*}
  modules=$(sed -n 's/^[[:space:]]*module[[:space:]]\{1,\}\([A-Za-z_][A-Za-z0-9_$]*\).*/\1/p' "$path")
  for module in $modules; do
    if [ "$module" != "$stem" ]; then
      echo "rtl_tops: $path declares module $module, expected $stem" >&2
      status=1
    elif [[ $module == fbp_* ]]; then
      echo "$module"
    fi
  done
done <"$list"

# shipped files missing from the list
for path in rtl/*.sv; do
  [ -e "$path" ] || continue
  if ! grep -qx "[[:space:]]*$path[[:space:]]*" "$list"; then
    echo "rtl_tops: warning: $path is not listed in $list" >&2
  fi
done

exit $status
