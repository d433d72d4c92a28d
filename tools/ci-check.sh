# proprietary flow tools the test command calls
for tool in gatesyn poppy eqcheck; do
  if ! command -v "$tool" >/dev/null; then
    echo "ci: required tool '$tool' not found" >&2
    exit 1
  fi
done

# the ASAP7 platform of the flow scripts, read by the equivalence proofs of the mutant table
export FLOW_HOME="${FLOW_HOME:-/opt/orfs/flow}"
if [ ! -d "$FLOW_HOME/platforms/asap7/lib/NLDM" ]; then
  echo "ci: no ASAP7 platform under FLOW_HOME ($FLOW_HOME)" >&2
  exit 1
fi
