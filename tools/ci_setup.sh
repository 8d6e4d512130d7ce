#!/usr/bin/env bash
# installs what CI needs when it is missing and stops, naming the tool, where a tool cannot be installed
set -euo pipefail

# commands that come with the machine and have no package here
machine_tools="gatesyn poppy verilator slang"
# commands installed from Debian's packages when missing, as command:package
apt_tools="make:make python3:python3 awk:gawk timeout:coreutils openocd:openocd"

missing=""
for tool in $machine_tools; do
  command -v "$tool" > /dev/null || missing="$missing $tool"
done
if [ -n "$missing" ]; then
  echo "ci setup: missing machine tools:$missing" >&2
  exit 1
fi

packages=""
for entry in $apt_tools; do
  command -v "${entry%%:*}" > /dev/null || packages="$packages ${entry#*:}"
done
if [ -n "$packages" ]; then
  echo "ci setup: installing$packages"
  apt-get update -q > /dev/null
  DEBIAN_FRONTEND=noninteractive apt-get install -y -q $packages > /dev/null
fi

echo "ci setup: tools present"
