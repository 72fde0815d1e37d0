# Sourced by synth.sh and pnr.sh once root, build, top and cores are set

# SOURCE SNAPSHOT
# The flow reads a copy, so edits made during the run do not mix into it
rm -rf "$build/src"
mkdir -p "$build/src"
cp -rp "$root/rtl" "$root/syn" "$build/src/"

flow=(make --no-print-directory -C "$FLOW_HOME"
  DESIGN_CONFIG="$build/src/syn/config.mk"
  GYB_ROOT="$build/src"
  WORK_HOME="$build/flow"
  DESIGN_NAME="$top"
  NUM_CORES="$cores")
